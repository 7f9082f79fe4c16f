// Reference model of the acquisition engine: capture, replica, search grid and results
package lgn_dv_acq_pkg;
  import lgn_pkg::*;
  import lgn_dv_pkg::*;

  import "DPI-C" function void lgn_acq_grid_open(
    input int length,
    input int cell_count,
    input int bin_count
  );
  import "DPI-C" function void lgn_acq_grid_wipe(
    input int k,
    input int c,
    input int s
  );
  import "DPI-C" function void lgn_acq_grid_sample(
    input int n,
    input int i,
    input int q
  );
  import "DPI-C" function void lgn_acq_grid_replica(
    input int h,
    input int code_bit
  );
  import "DPI-C" function void lgn_acq_grid_run(
    input int coherent,
    input int intervals,
    input int start,
    input int step,
    input int sq_shift
  );
  import "DPI-C" function int unsigned lgn_acq_grid_cell(
    input int b,
    input int c
  );

  localparam int AcqLanes = 512;
  localparam int AcqSnapWords = 10240;
  localparam int AcqFixedCycles = 1200;

  // Register offsets in the acquisition region
  localparam logic [RegAddrW-1:0] AcqRegCtrl = 20'h000;
  localparam logic [RegAddrW-1:0] AcqRegStatus = 20'h004;
  localparam logic [RegAddrW-1:0] AcqRegCapLen = 20'h008;
  localparam logic [RegAddrW-1:0] AcqRegRate = 20'h00C;
  localparam logic [RegAddrW-1:0] AcqRegCapShift = 20'h010;
  localparam logic [RegAddrW-1:0] AcqRegCapIndex = 20'h014;
  localparam logic [RegAddrW-1:0] AcqRegSnapAddr = 20'h01C;
  localparam logic [RegAddrW-1:0] AcqRegSnapData = 20'h020;
  localparam logic [RegAddrW-1:0] AcqRegCodeLen = 20'h030;
  localparam logic [RegAddrW-1:0] AcqRegCodeCfg = 20'h034;
  localparam logic [RegAddrW-1:0] AcqRegCodeTaps = 20'h038;
  localparam logic [RegAddrW-1:0] AcqRegCodeInit = 20'h03C;
  localparam logic [RegAddrW-1:0] AcqRegCodeShort = 20'h040;
  localparam logic [RegAddrW-1:0] AcqRegCodeMem = 20'h044;
  localparam logic [RegAddrW-1:0] AcqRegCohLen = 20'h050;
  localparam logic [RegAddrW-1:0] AcqRegNcCount = 20'h054;
  localparam logic [RegAddrW-1:0] AcqRegDoppStart = 20'h058;
  localparam logic [RegAddrW-1:0] AcqRegDoppStep = 20'h05C;
  localparam logic [RegAddrW-1:0] AcqRegDoppCount = 20'h060;
  localparam logic [RegAddrW-1:0] AcqRegSqShift = 20'h064;
  localparam logic [RegAddrW-1:0] AcqRegRatio = 20'h068;
  localparam logic [RegAddrW-1:0] AcqRegPeak = 20'h080;
  localparam logic [RegAddrW-1:0] AcqRegPeakCell = 20'h084;
  localparam logic [RegAddrW-1:0] AcqRegPeakBin = 20'h088;
  localparam logic [RegAddrW-1:0] AcqRegPeakFreq = 20'h08C;
  localparam logic [RegAddrW-1:0] AcqRegSecond = 20'h090;
  localparam logic [RegAddrW-1:0] AcqRegSecondCell = 20'h094;
  localparam logic [RegAddrW-1:0] AcqRegSearchCycles = 20'h098;
  localparam logic [RegAddrW-1:0] AcqRegLaneData = 20'h09C;

  localparam logic [31:0] AcqCmdCapture = 32'h1;
  localparam logic [31:0] AcqCmdSearch = 32'h2;
  localparam logic [31:0] AcqCmdAbort = 32'h4;

  // Wipe-off table of the tracking channels
  function automatic int wipe_round(real x);
    return (x >= 0.0) ? int'($floor(x + 0.5)) : -int'($floor(-x + 0.5));
  endfunction

  function automatic int wipe_cos(int k);
    return wipe_round(7.0 * $cos(2.0 * LgnPi * (real'(k) + 0.5) / 32.0));
  endfunction

  function automatic int wipe_sin(int k);
    return wipe_round(7.0 * $sin(2.0 * LgnPi * (real'(k) + 0.5) / 32.0));
  endfunction

  // Register settings of one capture and search
  class lgn_acq_config;
    int unsigned cap_len;
    int unsigned rate;
    int unsigned cap_shift;
    int unsigned code_len;
    int unsigned src;
    bit boc;
    int unsigned stages_a, stages_b;
    int unsigned taps_a, taps_b;
    int unsigned init_a, init_b;
    int unsigned short_len_a;
    int unsigned mem_base;
    int unsigned coh_len;
    int unsigned nc_count;
    int unsigned dopp_start;
    int unsigned dopp_step;
    int unsigned dopp_count;
    int unsigned sq_shift;
    int unsigned ratio;

    // Reset values of the registers
    function new();
      cap_len = 10230;
      rate = 183072981;
      cap_shift = 5;
      code_len = 1023;
      src = 0;
      boc = 0;
      stages_a = 0;
      stages_b = 0;
      taps_a = 0;
      taps_b = 0;
      init_a = 0;
      init_b = 0;
      short_len_a = 0;
      mem_base = 0;
      coh_len = 2046;
      nc_count = 1;
      dopp_start = 0;
      dopp_step = 0;
      dopp_count = 1;
      sq_shift = 0;
      ratio = 32;
    endfunction

    function void use_lfsr(lgn_lfsr_code_cfg cfg);
      src = 1;
      stages_a = cfg.stages_a;
      stages_b = cfg.stages_b;
      taps_a = cfg.taps_a;
      taps_b = cfg.taps_b;
      init_a = cfg.init_a;
      init_b = cfg.init_b;
      short_len_a = cfg.short_len_a;
    endfunction

    // Bins centred on zero, `spacing_hz` apart, for the snapshot rate of `rate`
    function void center_bins(int unsigned count, real spacing_hz);
      real snap_hz;
      real step;
      snap_hz = LgnSampleRate * real'(rate) / 4294967296.0;
      step = spacing_hz / snap_hz * 4294967296.0;
      dopp_count = count;
      dopp_step = 32'(longint'($floor(step + 0.5)));
      dopp_start = 32'(-longint'($floor(step + 0.5)) * longint'((count - 1) / 2));
    endfunction

    function real bin_hz(int b);
      int signed word;
      word = int'(dopp_start + 32'(b) * dopp_step);
      return real'(word) / 4294967296.0 * LgnSampleRate * real'(rate) / 4294967296.0;
    endfunction

    function int unsigned cells();
      return 2 * code_len;
    endfunction

    function int unsigned blocks();
      return (cells() + AcqLanes - 1) / AcqLanes;
    endfunction

    function longint unsigned pass_cycles();
      return longint'(dopp_count) * blocks() * nc_count * coh_len;
    endfunction

    function void add(ref lgn_reg_write_t writes[$], input logic [RegAddrW-1:0] base,
                      input logic [RegAddrW-1:0] offset, input logic [31:0] value);
      lgn_reg_write_t w;
      w.addr = base + offset;
      w.data = value;
      writes.push_back(w);
    endfunction

    function void capture_writes(ref lgn_reg_write_t writes[$], input logic [RegAddrW-1:0] base);
      add(writes, base, AcqRegCapLen, cap_len);
      add(writes, base, AcqRegRate, rate);
      add(writes, base, AcqRegCapShift, cap_shift);
    endfunction

    function void search_writes(ref lgn_reg_write_t writes[$], input logic [RegAddrW-1:0] base);
      add(writes, base, AcqRegCodeLen, code_len);
      add(writes, base, AcqRegCodeCfg, {3'd0, 5'(stages_b), 3'd0, 5'(stages_a), 11'd0, boc, 2'd0,
                                     2'(src)});
      add(writes, base, AcqRegCodeTaps, {16'(taps_b), 16'(taps_a)});
      add(writes, base, AcqRegCodeInit, {16'(init_b), 16'(init_a)});
      add(writes, base, AcqRegCodeShort, short_len_a);
      add(writes, base, AcqRegCodeMem, mem_base);
      add(writes, base, AcqRegCohLen, coh_len);
      add(writes, base, AcqRegNcCount, nc_count);
      add(writes, base, AcqRegDoppStart, dopp_start);
      add(writes, base, AcqRegDoppStep, dopp_step);
      add(writes, base, AcqRegDoppCount, dopp_count);
      add(writes, base, AcqRegSqShift, sq_shift);
      add(writes, base, AcqRegRatio, ratio);
    endfunction
  endclass

  // Results of one search as the registers report them
  typedef struct {
    int unsigned peak;
    int unsigned peak_cell;
    int unsigned peak_bin;
    int unsigned peak_freq;
    int unsigned second;
    int unsigned second_cell;
    bit pass;
  } lgn_acq_result_t;

  class lgn_acq_model;
    // snapshot samples, four to a word
    int snap_i[];
    int snap_q[];
    bit snap_valid;

    // capture in progress
    longint unsigned phi;
    int unsigned rho;
    int acc_i, acc_q;
    int unsigned captured;
    int unsigned capture_words;
    longint unsigned if_word;
    lgn_acq_config capture_cfg;

    // last search
    bit code[];
    lgn_acq_result_t result;
    int unsigned lanes[AcqLanes];
    int unsigned grid_cells;
    int unsigned grid_bins;

    function new();
      snap_i = new[4 * AcqSnapWords];
      snap_q = new[4 * AcqSnapWords];
      foreach (snap_i[j]) begin
        snap_i[j] = 0;
        snap_q[j] = 0;
      end
      snap_valid = 0;
      captured = 0;
    endfunction

    // Capture
    function void capture_start(lgn_acq_config cfg, longint unsigned if_l1);
      capture_cfg = cfg;
      if_word = if_l1 & 48'hFFFF_FFFF_FFFF;
      phi = 0;
      rho = 0;
      acc_i = 0;
      acc_q = 0;
      captured = 0;
      capture_words = cfg.cap_len;
      snap_valid = 0;
    endfunction

    function int requantize(int a);
      int r;
      int y;
      r = (capture_cfg.cap_shift == 0) ? 0 : (1 << (capture_cfg.cap_shift - 1));
      y = (a + r) >>> capture_cfg.cap_shift;
      if (y > 7) return 7;
      if (y < -8) return -8;
      return y;
    endfunction

    // One conditioned input sample; returns 1 once the snapshot is complete
    function bit capture_step(int in_i, int in_q);
      int k;
      longint unsigned sum;
      if (captured >= 4 * capture_words) return 1;
      k = int'(phi[47:43]);
      acc_i += in_i * wipe_cos(k) + in_q * wipe_sin(k);
      acc_q += in_q * wipe_cos(k) - in_i * wipe_sin(k);
      phi = (phi + if_word) & 48'hFFFF_FFFF_FFFF;
      sum = longint'(rho) + longint'(capture_cfg.rate);
      rho = 32'(sum);
      if (sum[32]) begin
        snap_i[captured] = requantize(acc_i);
        snap_q[captured] = requantize(acc_q);
        acc_i = 0;
        acc_q = 0;
        captured++;
        if (captured == 4 * capture_words) snap_valid = 1;
      end
      return captured >= 4 * capture_words;
    endfunction

    function logic [31:0] word(int unsigned w);
      logic [31:0] value;
      for (int k = 0; k < 4; k++) begin
        value[8*k+4+:4] = 4'(snap_i[4*w+k]);
        value[8*k+:4] = 4'(snap_q[4*w+k]);
      end
      return value;
    endfunction

    function void set_word(int unsigned w, logic [31:0] value);
      for (int k = 0; k < 4; k++) begin
        snap_i[4*w+k] = int'($signed(value[8*k+4+:4]));
        snap_q[4*w+k] = int'($signed(value[8*k+:4]));
      end
      snap_valid = 1;
    endfunction

    // Code bits of the search
    function void make_code(lgn_acq_config cfg, lgn_cram_shadow cram);
      code = new[cfg.code_len];
      if (cfg.src == 2) begin
        foreach (code[k]) code[k] = cram.chip(cfg.mem_base, k);
      end else begin
        lgn_lfsr_code_cfg lfsr;
        lfsr = new();
        lfsr.taps_a = cfg.taps_a;
        lfsr.taps_b = cfg.taps_b;
        lfsr.stages_a = cfg.stages_a;
        lfsr.stages_b = cfg.stages_b;
        lfsr.init_a = cfg.init_a;
        lfsr.init_b = cfg.init_b;
        lfsr.short_len_a = cfg.short_len_a;
        lfsr.epoch_chips(cfg.code_len, code);
      end
    endfunction

    function bit replica_bit(lgn_acq_config cfg, int unsigned h);
      bit value;
      value = code[h/2];
      if (cfg.boc) value ^= h[0];
      return value;
    endfunction

    function int unsigned grid_value(int b, int c);
      return lgn_acq_grid_cell(b, c);
    endfunction

    static function int unsigned cyclic_distance(int unsigned a, int unsigned b, int unsigned n);
      int unsigned d;
      d = (a > b) ? a - b : b - a;
      return (d < n - d) ? d : n - d;
    endfunction

    // Search of the present snapshot
    function void search(lgn_acq_config cfg, lgn_cram_shadow cram);
      int unsigned n, total;
      int unsigned best, best_cell, best_bin, second, second_cell;
      longint unsigned lhs, rhs;
      n = cfg.cells();
      total = cfg.coh_len * cfg.nc_count;
      make_code(cfg, cram);
      lgn_acq_grid_open(int'(total), int'(n), int'(cfg.dopp_count));
      for (int k = 0; k < 32; k++) lgn_acq_grid_wipe(k, wipe_cos(k), wipe_sin(k));
      for (int unsigned j = 0; j < total; j++) lgn_acq_grid_sample(j, snap_i[j], snap_q[j]);
      for (int unsigned h = 0; h < n; h++) lgn_acq_grid_replica(h, replica_bit(cfg, h));
      lgn_acq_grid_run(cfg.coh_len, cfg.nc_count, cfg.dopp_start, cfg.dopp_step, cfg.sq_shift);
      grid_cells = n;
      grid_bins  = cfg.dopp_count;

      // peak over all bins, first in search order on a tie
      best = 0;
      best_cell = 0;
      best_bin = 0;
      for (int unsigned b = 0; b < cfg.dopp_count; b++)
      for (int unsigned c = 0; c < n; c++)
      if (grid_value(b, c) > best) begin
        best = grid_value(b, c);
        best_cell = c;
        best_bin = b;
      end

      // second peak of the peak's bin, more than one chip away, cyclically
      second = 0;
      second_cell = n;
      for (int unsigned c = 0; c < n; c++)
      if (cyclic_distance(c, best_cell, n) > 2 &&
          (second_cell == n || grid_value(best_bin, c) > second)) begin
        second = grid_value(best_bin, c);
        second_cell = c;
      end

      result.peak = best;
      result.peak_cell = best_cell;
      result.peak_bin = best_bin;
      result.peak_freq = cfg.dopp_start + best_bin * cfg.dopp_step;
      result.second = second;
      result.second_cell = second_cell;
      lhs = 16 * longint'(best);
      rhs = longint'(cfg.ratio) * longint'(second);
      result.pass = lhs > rhs;

      // lanes of the last pass
      for (int unsigned l = 0; l < AcqLanes; l++)
      lanes[l] = grid_value(cfg.dopp_count - 1, ((cfg.blocks() - 1) * AcqLanes + l) % n);
    endfunction

    function string describe();
      return $sformatf(
          "peak %0d at cell %0d bin %0d (freq 0x%08h), second %0d at cell %0d, pass %0b",
          result.peak,
          result.peak_cell,
          result.peak_bin,
          result.peak_freq,
          result.second,
          result.second_cell,
          result.pass
      );
    endfunction
  endclass

  // Snapshot made up directly at two samples per chip, for searches of a loaded snapshot
  class lgn_acq_echo;
    bit code[];
    bit boc;
    int unsigned delay;
    real freq;
    real amplitude;
    real phase;
  endclass

  function automatic void synth_snapshot(lgn_acq_model model, lgn_acq_echo echoes[$], real sigma,
                                         int unsigned samples, lgn_rng rng);
    for (int unsigned n = 0; n < samples; n++) begin
      real re, im;
      re = sigma * rng.gauss();
      im = sigma * rng.gauss();
      foreach (echoes[e]) begin
        int unsigned h;
        int unsigned cells;
        bit value;
        real angle;
        cells = 2 * echoes[e].code.size();
        h = (echoes[e].delay + n) % cells;
        value = echoes[e].code[h/2] ^ (echoes[e].boc & h[0]);
        angle = 2.0 * LgnPi * (echoes[e].phase + echoes[e].freq * real'(n));
        re += (value ? -1.0 : 1.0) * echoes[e].amplitude * $cos(angle);
        im += (value ? -1.0 : 1.0) * echoes[e].amplitude * $sin(angle);
      end
      model.snap_i[n] = lgn_band_front_end::quantize(re);
      model.snap_q[n] = lgn_band_front_end::quantize(im);
    end
    for (int unsigned n = samples; n < model.snap_i.size(); n++) begin
      model.snap_i[n] = 0;
      model.snap_q[n] = 0;
    end
    model.snap_valid = 1;
  endfunction
endpackage
