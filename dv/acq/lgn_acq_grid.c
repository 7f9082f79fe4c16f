// Noncoherent search grid of the acquisition engine, computed cell by cell
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

static int8_t *snap_i;
static int8_t *snap_q;
static int8_t *replica;
static uint32_t *grid;
static int snap_len;
static int cells;
static int bins;
static int wipe_cos[32];
static int wipe_sin[32];

static void release(void) {
  free(snap_i);
  free(snap_q);
  free(replica);
  free(grid);
  snap_i = snap_q = replica = 0;
  grid = 0;
}

void lgn_acq_grid_open(int length, int cell_count, int bin_count) {
  release();
  snap_len = length;
  cells = cell_count;
  bins = bin_count;
  snap_i = (int8_t *)calloc((size_t)length, 1);
  snap_q = (int8_t *)calloc((size_t)length, 1);
  replica = (int8_t *)calloc((size_t)cell_count, 1);
  grid = (uint32_t *)calloc((size_t)cell_count * (size_t)bin_count, sizeof(uint32_t));
}

void lgn_acq_grid_wipe(int k, int c, int s) {
  wipe_cos[k & 31] = c;
  wipe_sin[k & 31] = s;
}

void lgn_acq_grid_sample(int n, int i, int q) {
  if (n >= 0 && n < snap_len) {
    snap_i[n] = (int8_t)i;
    snap_q[n] = (int8_t)q;
  }
}

// +1 for a zero code bit, -1 for a one
void lgn_acq_grid_replica(int h, int bit) {
  if (h >= 0 && h < cells) replica[h] = bit ? -1 : 1;
}

static int64_t clamp16(int64_t x) {
  if (x > 32767) return 32767;
  if (x < -32768) return -32768;
  return x;
}

void lgn_acq_grid_run(int coherent, int intervals, int start, int step, int sq_shift) {
  int32_t *wiped_i = (int32_t *)malloc(sizeof(int32_t) * (size_t)coherent * (size_t)intervals);
  int32_t *wiped_q = (int32_t *)malloc(sizeof(int32_t) * (size_t)coherent * (size_t)intervals);
  int total = coherent * intervals;
  for (int b = 0; b < bins; b++) {
    uint32_t freq = (uint32_t)start + (uint32_t)b * (uint32_t)step;
    uint32_t theta = 0;
    for (int n = 0; n < total; n++) {
      int k = (int)(theta >> 27);
      int x = snap_i[n], y = snap_q[n];
      wiped_i[n] = x * wipe_cos[k] + y * wipe_sin[k];
      wiped_q[n] = y * wipe_cos[k] - x * wipe_sin[k];
      theta += freq;
    }
    for (int c = 0; c < cells; c++) {
      uint64_t sum = 0;
      for (int i = 0; i < intervals; i++) {
        int64_t re = 0, im = 0;
        int h = (int)(((int64_t)c + (int64_t)i * coherent) % cells);
        for (int n = i * coherent; n < (i + 1) * coherent; n++) {
          int r = replica[h];
          re += r * wiped_i[n];
          im += r * wiped_q[n];
          if (++h == cells) h = 0;
        }
        re = clamp16(re >> sq_shift);
        im = clamp16(im >> sq_shift);
        sum += (uint64_t)(re * re + im * im);
      }
      grid[(size_t)b * (size_t)cells + (size_t)c] = sum > 0xFFFFFFFFull ? 0xFFFFFFFFu : (uint32_t)sum;
    }
  }
  free(wiped_i);
  free(wiped_q);
}

unsigned int lgn_acq_grid_cell(int b, int c) {
  if (!grid || b < 0 || b >= bins || c < 0 || c >= cells) return 0;
  return grid[(size_t)b * (size_t)cells + (size_t)c];
}

#ifdef __cplusplus
}
#endif
