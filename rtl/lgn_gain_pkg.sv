// Types, number formats and micro-operations of the gain unit
package lgn_gain_pkg;

  import lgn_pkg::*;
  import lgn_track_pkg::*;

  // Floating point of the datapath: value = mant 2^expo, mant normalized to
  // bit 23 or zero
  localparam int unsigned MantW = 24;
  localparam int unsigned ExpW = 10;
  localparam int signed ExpMax = 2 ** (ExpW - 1) - 1;
  localparam int signed ExpMin = -(2 ** (ExpW - 1));

  typedef struct packed {
    logic sign;
    logic signed [ExpW-1:0] expo;
    logic [MantW-1:0] mant;
  } gfloat_t;

  localparam gfloat_t FloatZero = '{sign: 1'b0, expo: '0, mant: '0};

  // Register file and operand space
  localparam int unsigned NumRegs = 122;
  localparam int unsigned RegIndexW = $clog2(NumRegs);
  localparam int unsigned OperandW = 8;
  localparam int unsigned ConstBase = 128;

  // Result sinks beyond the register file
  localparam logic [OperandW-1:0] SinkGc = 8'd128;
  localparam logic [OperandW-1:0] SinkGf = 8'd129;
  localparam logic [OperandW-1:0] SinkGr = 8'd130;
  localparam logic [OperandW-1:0] SinkHf = 8'd131;
  localparam logic [OperandW-1:0] SinkHr = 8'd132;
  localparam logic [OperandW-1:0] SinkBn = 8'd136;
  localparam logic [OperandW-1:0] SinkQa = 8'd137;
  localparam logic [OperandW-1:0] SinkTreq = 8'd138;
  localparam logic [OperandW-1:0] SinkLevel = 8'd139;
  localparam logic [OperandW-1:0] SinkFlag = 8'd140;
  localparam logic [OperandW-1:0] SinkSettle = 8'd141;

  // Register formats of the host
  localparam int unsigned RealMantW = 16;
  localparam int unsigned RealExpW = 8;
  localparam int unsigned SlopeFrac = 12;
  localparam int unsigned HzFrac = 8;
  localparam int unsigned LogW = 16;
  localparam int unsigned HzW = 16;
  localparam int unsigned IterW = 10;
  localparam int unsigned LevelW = 3;
  localparam int unsigned NumLevels = 6;
  localparam int unsigned NumBounds = NumLevels - 1;
  localparam int unsigned NumRows = 2 * NumLevels;
  localparam int unsigned CoefWords = 8;
  localparam int unsigned EpochMsW = 4;
  localparam int unsigned MaxInterval = 200;
  localparam int unsigned PullInBins = 7;
  localparam int unsigned FallbackHalfW = 8;
  localparam int unsigned GainWordW = GainMantW + GainExpW;

  typedef logic [RealExpW+RealMantW-1:0] real_word_t;

  // Micro-operations. The first group runs in the arithmetic pipeline and
  // writes a register or a sink, the second runs in the sequencer.
  typedef logic [4:0] op_t;
  localparam op_t UopFma = 5'd0;
  localparam op_t UopLog = 5'd1;
  localparam op_t UopExp = 5'd2;
  localparam op_t UopRcpSeed = 5'd3;
  localparam op_t UopRsqSeed = 5'd4;
  localparam op_t UopCorr = 5'd5;
  localparam op_t UopMax = 5'd6;
  localparam op_t UopMin = 5'd7;
  localparam op_t UopCmpLe = 5'd8;
  localparam op_t UopToInt = 5'd9;
  localparam op_t UopToLog = 5'd10;
  localparam op_t UopToGain = 5'd11;
  localparam op_t UopToHz = 5'd12;
  localparam op_t UopToReal = 5'd13;
  localparam op_t UopLoad = 5'd14;
  localparam op_t UopBranch = 5'd16;
  localparam op_t UopCall = 5'd17;
  localparam op_t UopRet = 5'd18;
  localparam op_t UopQuant = 5'd19;
  localparam op_t UopLevel = 5'd20;
  localparam op_t UopForm = 5'd21;
  localparam op_t UopFlagInit = 5'd22;
  localparam op_t UopIter = 5'd23;
  localparam op_t UopKfEnd = 5'd24;
  localparam op_t UopEmit = 5'd25;
  localparam op_t UopEnd = 5'd26;
  localparam op_t UopFlagSet = 5'd27;
  localparam op_t UopHold = 5'd28;
  localparam op_t UopClear = 5'd29;
  localparam op_t UopMode = 5'd30;

  // Branch conditions
  typedef logic [4:0] cond_t;
  localparam cond_t CondAlways = 5'd0;
  localparam cond_t CondQuiet = 5'd1;
  localparam cond_t CondPullIn = 5'd2;
  localparam cond_t CondStrong = 5'd3;
  localparam cond_t CondFallback = 5'd4;
  localparam cond_t CondKalman = 5'd5;
  localparam cond_t CondFallbackFll1 = 5'd6;
  localparam cond_t CondStates1 = 5'd8;
  localparam cond_t CondStates2 = 5'd9;
  localparam cond_t CondDone = 5'd11;
  localparam cond_t CondSameLevel = 5'd12;
  localparam cond_t CondAssist = 5'd13;
  localparam cond_t CondFormPll1 = 5'd14;
  localparam cond_t CondFormPll2 = 5'd15;
  localparam cond_t CondFormFll1 = 5'd16;
  localparam cond_t CondFormFll2 = 5'd17;
  localparam cond_t CondLost = 5'd18;
  localparam cond_t CondAdaptFll0 = 5'd19;
  localparam cond_t CondSegmented = 5'd20;
  localparam cond_t CondOpt = 5'd21;
  localparam cond_t CondEntryFll0 = 5'd22;
  localparam cond_t CondFlag = 5'd23;
  localparam cond_t CondOneEpoch = 5'd24;
  localparam cond_t CondStates3 = 5'd25;
  localparam cond_t CondStartMode = 5'd26;
  localparam cond_t CondForce = 5'd27;
  localparam cond_t CondFllTwo = 5'd28;
  localparam cond_t CondNoLoop = 5'd29;
  localparam cond_t CondNoCn0 = 5'd30;

  // Loop forms of the PIF correction table
  typedef logic [2:0] form_t;
  localparam form_t FormPll1 = 3'd0;
  localparam form_t FormPll2 = 3'd1;
  localparam form_t FormPll3 = 3'd2;
  localparam form_t FormFll1 = 3'd3;
  localparam form_t FormFll2 = 3'd4;

  // Form operand of UopForm
  localparam logic [9:0] FormFromStates = 10'd5;
  localparam logic [9:0] FormFromFallback = 10'd7;
  localparam logic [9:0] FormFromAdaptFll = 10'd8;
  localparam logic [9:0] FormFromPullinFll = 10'd9;
  localparam logic [9:0] FormFromEntryFll = 10'd10;
  localparam logic [9:0] FormFromForce = 10'd11;

  // Operand of UopMode: the entry search's PLL states, the entry set standing in, the
  // fallback set standing in, and no FLL assist
  localparam logic [9:0] ModeSearch = 10'd1;
  localparam logic [9:0] ModeEntry = 10'd2;
  localparam logic [9:0] ModeFllOnly = 10'd3;
  localparam logic [9:0] ModeNoAssist = 10'd4;

  // Parameters that UopLoad reads
  typedef logic [5:0] param_t;
  localparam param_t ParCn0 = 6'd0;
  localparam param_t ParEpochMs = 6'd1;
  localparam param_t ParJerk = 6'd2;
  localparam param_t ParK = 6'd3;
  localparam param_t ParTPrev = 6'd4;
  localparam param_t ParFloor = 6'd5;
  localparam param_t ParB1 = 6'd6;
  localparam param_t ParMu1 = 6'd7;
  localparam param_t ParB2 = 6'd8;
  localparam param_t ParE2 = 6'd9;
  localparam param_t ParB3 = 6'd10;
  localparam param_t ParE3 = 6'd11;
  localparam param_t ParTNew = 6'd12;
  localparam param_t ParStartBn = 6'd13;
  localparam param_t ParPullInBw = 6'd14;
  localparam param_t ParWaveInv2 = 6'd15;
  localparam param_t ParTol = 6'd16;
  localparam param_t ParPullInHalf = 6'd17;
  localparam param_t ParPeriod = 6'd23;
  localparam param_t ParFallbackHalf = 6'd24;
  localparam param_t ParEntryQa = 6'd25;
  localparam param_t ParHoldMargin = 6'd26;
  localparam param_t ParHoldFloor = 6'd27;
  localparam param_t ParOscH0 = 6'd28;
  localparam param_t ParOscHm2 = 6'd29;
  localparam param_t ParCarrier2 = 6'd30;
  localparam param_t ParWaveInv = 6'd31;
  localparam param_t ParFllFraction = 6'd32;
  localparam param_t ParFllCap = 6'd33;
  localparam param_t ParFllMin = 6'd34;
  localparam param_t ParAssistFraction = 6'd35;
  localparam param_t ParAssistCap = 6'd36;
  localparam param_t ParForceBw = 6'd37;
  localparam param_t ParFallbackMin = 6'd38;
  localparam param_t ParFallbackNeed = 6'd39;
  localparam param_t ParForceCap = 6'd40;

  localparam int unsigned ImmW = 10;

  typedef struct packed {
    op_t op;
    logic [OperandW-1:0] dst;
    logic [OperandW-1:0] a;
    logic [OperandW-1:0] b;
    logic [OperandW-1:0] c;
    logic neg_p;
    logic neg_c;
    logic invert;
    cond_t cond;
    logic [ImmW-1:0] imm;
  } uop_t;

  // Channel state that a solve starts from
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    chan_mode_e mode;
    logic [Cn0W-1:0] cn0;
    logic pilot;
    logic seen;
    logic synced;
    logic [PeriodW-1:0] period;
    band_e band;
    logic [EpochMsW-1:0] epoch_ms;
    logic kalman;
    logic row_check;
    logic [IntervalW-1:0] t_prev;
    logic [JerkW-1:0] jerk;
    logic level_valid;
    logic [LevelW-1:0] level;
    logic absent;
    logic false_lock;
    logic fl_strong;
  } solve_ctx_t;

  // Outcome of a solve for the channel state
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    chan_mode_e mode;
    logic row_check;
    logic [Cn0W-1:0] cn0;
    logic [IntervalW-1:0] t;
    logic level_valid;
    logic [LevelW-1:0] level;
    logic kalman;
    logic limit;
    logic [IterW-1:0] iterations;
    logic [HzW-1:0] bn;
    real_word_t qa;
    logic hold_valid;
    logic hold_ok;
  } solve_done_t;

  // Global registers as the datapath sees them
  typedef struct packed {
    logic enable;
    logic osc;
    logic [1:0] pll_states;
    logic [1:0] start_fll;
    logic [1:0] fallback_fll;
    logic [1:0] adaptive_fll;
    logic [1:0] pullin_fll;
    logic [1:0] start_pll;
    logic start_kalman;
    logic [1:0] entry_fll;
    logic [Cn0W-1:0] cn0_step;
    real_word_t k;
    logic [JerkW-1:0] jerk;
    real_word_t floor;
    logic [LogW-1:0] hyst;
    real_word_t tol;
    logic [IterW-1:0] limit;
    logic [HzW-1:0] pullin_bw;
    logic [HzW-1:0] start_bn;
    logic [PullInBins-1:0][HzW-1:0] pullin_table;
    logic [Cn0W-1:0] start_cn0;
    logic [FallbackHalfW-1:0] fallback_half;
    real_word_t entry_qa;
    gain_t dll_prop;
    gain_t dll_int;
    logic [NumBounds-1:0][LogW-1:0] bounds;
    logic [7:0] hold_margin;
    logic [7:0] hold_floor2;
    logic [7:0] hold_floor3;
    logic [7:0] fll_fraction;
    logic [7:0] fll_cap;
    logic [7:0] fll_min;
    logic [7:0] assist_fraction;
    logic [7:0] assist_cap;
    logic [7:0] force_cap;
    logic fl_assist;
    logic [1:0] force_fll;
    logic [7:0] fallback_min;
    logic [7:0] fallback_need;
    real_word_t [1:0] osc_h0;
    real_word_t [1:0] osc_hm2;
  } gain_cfg_t;

  typedef logic [NumRows-1:0][CoefWords-1:0][RealExpW+RealMantW-1:0] coef_table_t;

  // Per-channel registers read through the register block
  typedef struct packed {
    logic [IntervalW-1:0] t;
    chan_mode_e mode;
    logic [LevelW-1:0] level;
    logic requested;
    logic in_flight;
    logic jerk_held;
    logic active;
    logic hold;
    gen_t gen;
    logic [HzW-1:0] bn;
    logic limit_flag;
    logic drop_flag;
    logic [IterW-1:0] iterations;
    real_word_t qa;
    logic synced;
    logic [PeriodW-1:0] period;
  } chan_view_t;

  // Helpers

  // Unsigned-magnitude comparison a < b of two normalized floats
  function automatic logic float_less(gfloat_t a, gfloat_t b);
    logic a_zero, b_zero, mag_less, mag_equal;
    a_zero = a.mant == '0;
    b_zero = b.mant == '0;
    if (a_zero && b_zero) return 1'b0;
    if (a_zero) return !b.sign;
    if (b_zero) return a.sign;
    if (a.sign != b.sign) return a.sign;
    mag_less = (a.expo < b.expo) || ((a.expo == b.expo) && (a.mant < b.mant));
    mag_equal = (a.expo == b.expo) && (a.mant == b.mant);
    return a.sign ? !(mag_less || mag_equal) : mag_less;
  endfunction

endpackage
