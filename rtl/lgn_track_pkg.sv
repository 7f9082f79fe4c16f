// Types private to the tracking loops
package lgn_track_pkg;

  import lgn_pkg::*;

  // Field widths
  localparam int unsigned GainMantW = 16;
  localparam int unsigned GainExpW = 6;
  localparam int unsigned IntervalW = 8;
  localparam int unsigned BitPeriodW = 5;
  localparam int unsigned PeriodW = SecLenW;
  localparam int unsigned SumW = 32;
  localparam int unsigned FllAccW = 46;
  localparam int unsigned FreqStateW = 64;
  localparam int unsigned RateStateW = 48;
  localparam int unsigned PropW = 48;
  localparam int unsigned CodeStateW = 64;
  localparam int unsigned RefIndexW = 32;
  localparam int unsigned SampleCountW = 24;

  // Fixed points of the estimator terms (see the loop engine section)
  localparam int unsigned FreqTermShift = 32;
  localparam int unsigned RateTermShift = 42;

  typedef enum logic [1:0] {
    ModeFll = 2'd0,
    ModePll = 2'd1
  } loop_mode_e;

  typedef struct packed {
    logic [GainMantW-1:0] mant;
    logic [GainExpW-1:0]  expo;
  } gain_t;

  typedef struct packed {
    logic [IntervalW-1:0] t;
    logic [1:0] mode;
    logic [1:0] pll_states;
    logic [1:0] fll_states;
    logic enable;
    gain_t gc;
    gain_t gf;
    gain_t gr;
    gain_t hf;
    gain_t hr;
    gain_t dp;
    gain_t di;
  } gain_set_t;

  typedef struct packed {
    gen_t gen;
    logic aligned;
    gain_set_t set;
  } pending_set_t;

  typedef struct packed {
    logic pilot;
    logic [1:0] mode;
    logic bit_sync;
    logic [BitPeriodW-1:0] bit_period;
    logic [BitPeriodW-1:0] bit_phase;
  } track_cfg_t;

  typedef struct packed {
    logic signed [SumW-1:0] i;
    logic signed [SumW-1:0] q;
  } cplx_sum_t;

  // Sum context row
  typedef struct packed {
    gen_t gen;
    gain_set_t set;
    logic [IntervalW-1:0] count;
    logic fresh;
    logic wait_edge;
    logic [EpochW-1:0] epoch_next;
    logic [BitPeriodW-1:0] bit_count;
    cplx_sum_t sum_p;
    cplx_sum_t sum_e;
    cplx_sum_t sum_l;
    cplx_sum_t bit_p;
    cplx_sum_t bit_e;
    cplx_sum_t bit_l;
    cplx_sum_t half;
    logic signed [FllAccW-1:0] cross_acc;
    logic signed [FllAccW-1:0] dot_acc;
  } sum_row_t;

  // Estimator context row
  typedef struct packed {
    gen_t gen;
    logic signed [FreqStateW-1:0] freq;
    logic signed [RateStateW-1:0] rate;
    logic signed [PropW-1:0] prop;
    logic signed [CarrRateW-1:0] rate_word;
    logic signed [CodeStateW-1:0] code;
    logic [RefIndexW-1:0] ref_index;
    logic aid_on;
  } est_row_t;

  // Closed interval, passed beside the discriminators
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    sample_index_t index;
    logic aid_on;
    logic signed [AidFreqW-1:0] aid_freq;
    gain_set_t set;
  } interval_t;

  typedef struct packed {
    chan_t chan;
    est_row_t row;
  } est_init_t;

  // Channel loop state mirrored for registers and the lock status word
  typedef struct packed {
    logic [IntervalW-1:0] t;
    logic [1:0] mode;
    logic enable;
    logic sec_sync;
  } loop_status_t;

  typedef enum logic [1:0] {
    DropNone = 2'd0,
    DropGen  = 2'd1,
    DropMode = 2'd2,
    DropT    = 2'd3
  } drop_e;

  // Open loop, FLL-only, one epoch, every gain zero
  localparam gain_set_t OpenLoopSet = '{t: IntervalW'(1), mode: ModeFll, default: '0};

endpackage
