// Types shared by the lock and quality unit and its mode machine
package lgn_lock_pkg;

  import lgn_pkg::*;
  import lgn_track_pkg::*;

  localparam int unsigned EpochLenW = 2;
  localparam int unsigned LockTimeW = 24;
  localparam int unsigned MsW = 16;
  localparam int unsigned HistBins = 20;
  localparam int unsigned HistW = 8;
  localparam int unsigned SecCountW = 10;
  localparam int unsigned SyncQueueDepth = 8;
  localparam int unsigned Cn0SumW = 48;
  localparam int unsigned Cn0TermW = 38;
  localparam int unsigned PowerW = 48;

  // Secondary-code correlation: one score per code offset
  localparam int unsigned SecMax = 25;
  localparam int unsigned ScoreW = 12;
  localparam int unsigned SoftW = 5;

  // Sticky event bits of LOCK_EVENTS
  localparam int unsigned NumEvents = 9;
  localparam int unsigned EvLockOn = 0;
  localparam int unsigned EvLockOff = 1;
  localparam int unsigned EvFalseLock = 2;
  localparam int unsigned EvSlip = 3;
  localparam int unsigned EvBitSync = 4;
  localparam int unsigned EvSecSync = 5;
  localparam int unsigned EvModeChange = 6;
  localparam int unsigned EvLost = 7;
  localparam int unsigned EvSecWrap = 8;

  typedef logic [NumEvents-1:0] lock_events_t;

  // Global settings from region 0x06000
  typedef struct packed {
    logic [8:0] irq_en;
    logic [3:0] cn0_shift;
    logic [11:0] cn0_settle;
    logic [15:0] pld_on;
    logic [15:0] pld_off;
    logic [3:0] pld_shift;
    logic [7:0] pld_settle;
    logic [15:0] false_thr;
    logic [3:0] false_shift;
    logic [15:0] slip_thr;
    logic [HistW-1:0] bit_count;
    logic [HistW-1:0] bit_margin;
    logic [SecCountW-1:0] sec_window;
    logic [SecCountW-1:0] sec_mismatch;
    logic [Cn0W-1:0] sec_cn0;
    logic [Cn0W-1:0] pll_cn0;
    logic [Cn0W-1:0] reentry_cn0;
    logic [Cn0W-1:0] lost_cn0;
    logic [MsW-1:0] pullin_ms;
    logic [MsW-1:0] timeout_ms;
    logic [MsW-1:0] lost_ms;
    logic [MsW-1:0] hold_ms;
    logic [MsW-1:0] start_timeout_ms;
    logic [7:0] pullin_scale;
    logic [7:0] hold_scale;
    logic [7:0] timeout_scale;
    logic [7:0] rehold_scale;
    logic [3:0] reentry_fails;
    logic [7:0] pld_sigma;
    logic [Cn0W-1:0] present_cn0;
    logic [Cn0W-1:0] absent_cn0;
    logic [MsW-1:0] presence_ms;
    logic [ScoreW-1:0] sec_watch;
    logic [HistW-1:0] bit_watch;
  } lock_cfg_t;

  // Hold state of a channel's PLL, as read in LOCK_STATE
  typedef enum logic [1:0] {
    HoldUnknown = 2'd0,
    HoldPass = 2'd1,
    HoldFail = 2'd2
  } hold_state_e;

  // Noise power of one epoch's prompt of the tracked component,
  // E|n|^2 = mant 2^expo in dump LSB^2, from the C/N0 meter
  localparam int unsigned NoiseMantW = 16;
  localparam int unsigned NoiseExpW = 6;

  typedef struct packed {
    logic [NoiseMantW-1:0] mant;
    logic [NoiseExpW-1:0] expo;
  } noise_t;

  // Per-channel state kept in flops
  typedef struct packed {
    logic running;
    logic adaptive;
    gen_t gen;
    logic restart;
    logic cn0_valid;
    logic [Cn0W-1:0] cn0;
    logic phase_lock;
    logic false_lock;
    logic fl_strong;
    logic bit_sync;
    logic [BitPeriodW-1:0] bit_phase;
    logic sec_sync;
    chan_mode_e mode;
    noise_t noise;
    logic sync_reset;
    hold_state_e hold;
    logic presence_known;
    logic absent;
  } chan_state_t;

  // Result of one epoch observation
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    logic cn0_valid;
    logic [Cn0W-1:0] cn0;
    logic pilot;
    logic synced;
    logic [PeriodW-1:0] period;
    logic aid_on;
    logic bit_sync;
    logic [BitPeriodW-1:0] bit_phase;
    logic sec_sync;
    logic sec_wrap;
    noise_t noise;
    logic [PowerW-1:0] power;
    logic sync_clear;
  } epoch_result_t;

  // Result of one interval observation
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    logic phase_lock;
    logic false_lock;
    logic fl_strong;
    logic slip;
    logic mode_change;
    chan_mode_e mode;
    logic sync_reset;
    logic fl_step;
    logic step_down;
  } itv_result_t;

  // Epoch pipeline: item carried down the stages and the row of each channel
  localparam int unsigned EpochStages = 14;
  localparam int unsigned SecIdxW = $clog2(SecMax);
  localparam int unsigned SecWaitW = 6;
  localparam int unsigned Cn0Blocks = 4;
  localparam int unsigned Cn0BlockW = 9;
  localparam int unsigned HistVecW = HistBins * HistW;
  localparam int unsigned ScoreVecW = SecMax * ScoreW;
  localparam int unsigned OverlayW = (HistVecW > ScoreVecW) ? HistVecW : ScoreVecW;

  typedef struct packed {
    chan_t chan;
    gen_t gen;
    logic [EpochW-1:0] epoch;
    logic pilot;
    logic [SecIndexW-1:0] sec_index;
    logic sec_chip;
    logic [PeriodW-1:0] sec_len;
    logic [BitPeriodW-1:0] period;
    logic aid_on;
    logic [EpochLenW-1:0] epoch_len;
  } lock_item_t;

  typedef logic signed [Cn0SumW-1:0] cn0_sum_t;

  // Window sums of the C/N0 meter
  typedef struct packed {
    cn0_sum_t signal;
    cn0_sum_t noise;
    cn0_sum_t [Cn0Blocks-1:0] signal_block;
    cn0_sum_t [Cn0Blocks-1:0] noise_block;
    logic [Cn0BlockW-1:0] block_count;
    logic [11:0] count;
    cn0_sum_t noise_snap;
    logic [3:0] snap_shift;
  } cn0_sums_t;

  // Secondary search and watch. The chips are learned by bank index.
  typedef struct packed {
    logic [SecMax-1:0] code;
    logic [SecMax-1:0] known;
    logic [SecCountW-1:0] pairs;
    logic [SecIdxW-1:0] offset;
    logic [SecIdxW-1:0] slips;
    logic [SecIdxW-1:0] moved;
    logic declare;
    logic follow;
    logic [BitPeriodW-1:0] follow_phase;
    logic waiting;
    logic host;
    logic [SecWaitW-1:0] wait_count;
    logic [SecIndexW-1:0] last_index;
    logic last_chip;
  } sec_row_t;

  // The scores of the offsets share the overlay with the bit-sync histogram
  typedef struct packed {
    cn0_sums_t sums;
    logic [EpochW-1:0] last_epoch;
    logic seen;
    logic [BitPeriodW-1:0] wrap;
    logic sec_done;
    sec_row_t sec;
    logic [OverlayW-1:0] overlay;
  } lock_row_t;

  // Terms of one epoch for the C/N0 sums and the secondary search
  typedef struct packed {
    logic signed [Cn0TermW-1:0] noise;
    logic signed [Cn0TermW-1:0] half;
    logic signed [Cn0TermW-1:0] cons;
    logic signed [Cn0TermW-1:0] cons_neg;
    logic signed [Cn0TermW-1:0] inphase;
    logic change;
    logic signed [SoftW-1:0] soft_product;
    logic [PowerW-1:0] power;
  } epoch_terms_t;

  // An item is current while its channel runs in the item's generation
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic gen_current(chan_state_t st, gen_t gen);
    return st.running && (st.gen == gen);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Constant tables, computed at elaboration with integer arithmetic only

  // round(2^16 log2(num / den)) for 1 <= num / den <= 2, by repeated squaring
  function automatic int unsigned log2_q16(longint unsigned num, longint unsigned den);
    longint unsigned y, acc;
    if (num >= 2 * den) return 32'd65536;
    y = (num << 30) / den;
    acc = 0;
    for (int k = 0; k < 20; k++) begin
      y = (y * y) >> 30;
      acc = acc << 1;
      if (y >= (64'd2 << 30)) begin
        acc = acc | 64'd1;
        y = y >> 1;
      end
    end
    return 32'((acc + 64'd8) >> 4);
  endfunction

  // Mantissa table of the C/N0 logarithm, round(256 log2(1 + (i + 0.5) / 64))
  localparam int unsigned LogIndexW = 6;
  localparam int unsigned LogFracW = 8;

  function automatic logic [LogFracW:0] log_entry(int unsigned index);
    return (LogFracW + 1)'((log2_q16(64'(128 + 2 * index + 1), 64'd128) + 128) >> 8);
  endfunction

  // Tables of the claim margin, 128 entries each with 10 fractional bits of
  // log2: round(1024 log2(1 + (i + 0.5) / 128)) and round(2^15 2^((i + 0.5) / 128))
  localparam int unsigned MarginIndexW = 7;
  localparam int unsigned MarginFracW = 10;

  function automatic logic [MarginFracW:0] margin_log_entry(int unsigned index);
    return (MarginFracW + 1)'((log2_q16(64'(256 + 2 * index + 1), 64'd256) + 32) >> 6);
  endfunction

  // Smallest mantissa whose log2 reaches the target, by bisection
  function automatic logic [15:0] margin_exp_entry(int unsigned index);
    int unsigned target, low, high, middle;
    target = 512 * index + 256;
    low = 32768;
    high = 65535;
    while (low < high) begin
      middle = (low + high) / 2;
      if (log2_q16(64'(middle), 64'd32768) >= target) high = middle;
      else low = middle + 1;
    end
    return 16'(low);
  endfunction

  // Bias of products across bit edges, round(160 log10(Pb / (Pb - 1))) in 1/16 dB
  function automatic logic [Cn0W-1:0] edge_bias(int unsigned period);
    if (period < 2) return '0;
    return Cn0W'((64'(log2_q16(64'(period), 64'(period - 1))) * 64'd481648 + 64'd327680000) /
                 64'd655360000);
  endfunction

  // 65536 mod Pb, added to the epoch count at each wrap of the epoch field
  function automatic logic [BitPeriodW-1:0] wrap_step(int unsigned period);
    if (period < 2) return '0;
    return BitPeriodW'(65536 % period);
  endfunction

endpackage
