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

  // Settling time of a set's loop in ms, 0 for a set without one (host sets)
  localparam int unsigned SettleW = 16;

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
    logic [SettleW-1:0] settle;
  } gain_set_t;

  // Per-channel state of the mode machine
  typedef enum logic [2:0] {
    ChanModeIdle = 3'd0,
    ChanModePullIn = 3'd1,
    ChanModePllStart = 3'd2,
    ChanModeAdaptive = 3'd3,
    ChanModeFallback = 3'd4,
    ChanModeLost = 3'd5,
    ChanModeReentry = 3'd6
  } chan_mode_e;

  // Pending slot; cmode is the mode-machine state a gain-unit set was made for
  typedef struct packed {
    gen_t gen;
    logic aligned;
    chan_mode_e cmode;
    gain_set_t set;
  } pending_set_t;

  // Channel row seen by the loop engine: TRACK_CFG, the sync in use, the
  // mode-machine state and the start fields. sec_clear withdraws the bank's
  // secondary sync of the tracked pilot after a SyncClear.
  typedef struct packed {
    logic pilot;
    logic [1:0] mode;
    logic bit_sync;
    logic [BitPeriodW-1:0] bit_period;
    logic [BitPeriodW-1:0] bit_phase;
    logic adaptive;
    chan_mode_e mode_state;
    logic [SecLenW-1:0] sec_len;
    logic sec_clear;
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
    logic [BitPeriodW-1:0] wrap_offset;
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
    logic signed [AidFreqW-1:0] aid_freq;
    logic signed [AidRateW-1:0] aid_rate;
  } est_row_t;

  // Sum pipeline between its decision and FLL stages
  localparam int unsigned SumHalfW = SumW + 1;
  localparam int unsigned ScaleShiftW = 5;

  typedef struct packed {
    logic signed [SumHalfW-1:0] i;
    logic signed [SumHalfW-1:0] q;
  } cplx_half_t;

  typedef struct packed {
    logic write;
    logic send;
    logic wipe;
    logic bit_end;
    logic seg_end;
    logic interval_end;
    logic [ScaleShiftW-1:0] shift;
  } sum_ctrl_t;

  // Closed interval, passed beside the discriminators
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    sample_index_t index;
    logic aid_on;
    logic signed [AidFreqW-1:0] aid_freq;
    logic signed [AidRateW-1:0] aid_rate;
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

  // Lock, mode and gain units
  localparam int unsigned Cn0W = 10;
  localparam int unsigned BnW = 16;
  localparam int unsigned JerkW = 16;

  // One epoch of the tracked component, seen by the lock unit
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    logic [EpochW-1:0] epoch;
    sample_index_t index;
    logic pilot;
    cplx_acc_t prompt;
    cplx_acc_t half;
    cplx_acc_t other_prompt;
    cplx_acc_t other_half;
    comp_dump_t comp;
    logic [PeriodW-1:0] sec_len;
    logic [BitPeriodW-1:0] bit_period;
    logic aid_on;
  } epoch_obs_t;

  // One closed interval, seen by the lock unit
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    logic [IntervalW-1:0] t;
    logic [1:0] loop_mode;
    logic signed [DiscrimOutW-1:0] phase;
    logic signed [DiscrimOutW-1:0] freq;
    cplx_sum_t prompt;
    logic [SettleW-1:0] settle;
  } interval_obs_t;

  // Sync results from the lock unit to the loop engine
  typedef enum logic [1:0] {
    SyncBit = 2'd0,
    SyncSecSlip = 2'd1,
    SyncSecDeclare = 2'd2,
    SyncClear = 2'd3
  } sync_kind_e;

  typedef struct packed {
    chan_t chan;
    gen_t gen;
    sync_kind_e kind;
    logic pilot;
    logic [BitPeriodW-1:0] bit_phase;
  } sync_event_t;

  // Mode machine state change, for the loop engine's pending-set match
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    chan_mode_e mode;
  } mode_event_t;

  // False-lock step of half a cycle per interval, for the loop engine
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    logic down;
  } freq_step_t;

  // Per-channel flags for the lock status word
  typedef struct packed {
    logic phase_lock;
    logic false_lock;
    logic bit_sync;
    logic sec_sync;
    chan_mode_e mode;
    logic [Cn0W-1:0] cn0;
  } lock_flags_t;

  // Channel state sent to the gain unit after every lock update
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    chan_mode_e mode;
    logic restart;
    logic [Cn0W-1:0] cn0;
    logic pilot;
    logic synced;
    logic [PeriodW-1:0] period;
    logic aid_on;
    logic absent;
    logic false_lock;
    logic fl_strong;
  } gain_status_t;

  // Hold test of a channel's PLL, from the gain unit to the mode machine
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    logic ok;
  } hold_result_t;

  // Gain set computed by the gain unit, for the pending slot
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    chan_mode_e mode;
    gain_set_t set;
    logic [BnW-1:0] bn;
    logic limit;
  } gain_result_t;

  // Aided jerk of one channel
  typedef struct packed {
    chan_t chan;
    logic [JerkW-1:0] jerk;
  } aid_jerk_t;

  // Open loop, FLL-only, one epoch, every gain zero
  localparam gain_set_t OpenLoopSet = '{t: IntervalW'(1), mode: ModeFll, default: '0};

endpackage
