// Shared widths, records and command types of the Lourdes-GNSS core
package lgn_pkg;

  // Channel organization
  localparam int unsigned MaxChannels = 64;
  localparam int unsigned ChanW = 6;
  localparam int unsigned SlotsPerBank = 8;
  localparam int unsigned SlotW = 3;
  localparam int unsigned MaxBanks = 8;
  localparam int unsigned BankW = 3;
  localparam int unsigned MaxBands = 2;
  localparam int unsigned GenW = 4;

  // Samples and time
  localparam int unsigned SampleW = 4;
  localparam int unsigned SampleIndexW = 64;

  // Carrier NCO
  localparam int unsigned CarrPhaseW = 48;
  localparam int unsigned CarrCycleW = 32;
  localparam int unsigned CarrFreqW = 48;
  localparam int unsigned CarrFreqExtW = 10;
  localparam int unsigned CarrRateW = 32;
  localparam int unsigned AidFreqW = 40;
  localparam int unsigned AidRateW = CarrRateW;
  localparam int unsigned AidJerkW = 16;
  localparam int unsigned WipeIndexW = 5;

  // Code NCO and generator
  localparam int unsigned CodeFracW = 48;
  localparam int unsigned CodeFreqW = 48;
  localparam int unsigned ChipW = 14;
  localparam int unsigned EpochW = 16;
  localparam int unsigned LfsrW = 16;
  localparam int unsigned LfsrStagesW = 5;
  localparam int unsigned SecIndexW = 10;
  localparam int unsigned SecLenW = 11;
  localparam int unsigned SpacingW = 5;
  localparam int unsigned CodeRatioW = 24;
  localparam int unsigned ReplicaLen = 33;

  // Correlators
  localparam int unsigned AccW = 24;
  localparam int unsigned NumTaps = 12;

  // Code RAM
  localparam int unsigned CramAddrW = 14;
  localparam int unsigned CramDataW = 32;
  localparam int unsigned CramTagW = 8;

  // Register bus
  localparam int unsigned RegAddrW = 20;
  localparam int unsigned RegDataW = 32;

  // Records and DMA
  localparam int unsigned RecordBytes = 128;
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiIdW = 4;

  // Tracking
  localparam int unsigned LockStatusW = 32;
  localparam int unsigned UpdateDelaySamples = 80;

  typedef logic [ChanW-1:0] chan_t;
  typedef logic [GenW-1:0] gen_t;
  typedef logic [SampleIndexW-1:0] sample_index_t;

  // Front-end samples and the sample bus
  typedef struct packed {
    logic signed [SampleW-1:0] i;
    logic signed [SampleW-1:0] q;
  } iq4_t;

  typedef struct packed {
    logic valid;
    sample_index_t index;
    iq4_t [MaxBands-1:0] band;
  } sample_bus_t;

  typedef enum logic [1:0] {
    BandL1 = 2'd0,
    BandL5 = 2'd1
  } band_e;

  // Channel configuration, written while the channel is idle
  typedef enum logic [1:0] {
    SrcOff = 2'd0,
    SrcLfsr = 2'd1,
    SrcMemory = 2'd2
  } code_src_e;

  typedef struct packed {
    logic [LfsrW-1:0] taps_a;
    logic [LfsrW-1:0] taps_b;
    logic [LfsrStagesW-1:0] stages_a;
    logic [LfsrStagesW-1:0] stages_b;
    logic [LfsrW-1:0] init_a;
    logic [LfsrW-1:0] init_b;
    logic [ChipW-1:0] short_len_a;
  } lfsr_cfg_t;

  typedef struct packed {
    code_src_e src;
    logic boc;
    lfsr_cfg_t lfsr;
    logic [CramAddrW-1:0] mem_base;
    logic [CramAddrW-1:0] sec_base;
    logic [SecLenW-1:0] sec_len;
  } comp_cfg_t;

  typedef struct packed {
    band_e band;
    logic [ChipW-1:0] code_len;
    logic [SpacingW-1:0] early_spacing;
    logic [SpacingW-1:0] very_early_spacing;
    logic [CodeRatioW-1:0] code_ratio;
    logic dump_record_en;
    comp_cfg_t data;
    comp_cfg_t pilot;
  } chan_cfg_t;

  // Configuration port from channel control to the banks, one register word at a time
  typedef enum logic [3:0] {
    CfgWordMain = 4'd0,
    CfgWordCodeLen = 4'd1,
    CfgWordCodeRatio = 4'd2,
    CfgWordDataCfg = 4'd3,
    CfgWordDataTaps = 4'd4,
    CfgWordDataInit = 4'd5,
    CfgWordDataShort = 4'd6,
    CfgWordDataMem = 4'd7,
    CfgWordDataSec = 4'd8,
    CfgWordPilotCfg = 4'd9,
    CfgWordPilotTaps = 4'd10,
    CfgWordPilotInit = 4'd11,
    CfgWordPilotShort = 4'd12,
    CfgWordPilotMem = 4'd13,
    CfgWordPilotSec = 4'd14
  } cfg_word_e;

  typedef struct packed {
    logic valid;
    logic write;
    chan_t chan;
    cfg_word_e word;
    logic [RegDataW-1:0] wdata;
  } cfg_req_t;

  typedef struct packed {
    logic valid;
    logic [RegDataW-1:0] rdata;
  } cfg_rsp_t;

  // Channel commands from channel control to the banks and to tracking
  typedef struct packed {
    logic valid;
    logic [SecIndexW-1:0] amount;
  } sec_correction_t;

  typedef enum logic [2:0] {
    CmdStart = 3'd0,
    CmdStop = 3'd1,
    CmdSecCorrect = 3'd2,
    CmdAid = 3'd3,
    CmdCapture = 3'd4
  } chan_op_e;

  // Aiding terms of one channel at its own band: frequency in the LSB of the carrier
  // NCO's total frequency, rate in the LSB of its rate word
  typedef struct packed {
    logic on;
    logic signed [AidFreqW-1:0] freq;
    logic signed [AidRateW-1:0] rate;
  } aid_terms_t;

  typedef struct packed {
    logic [LfsrW-1:0] state_a;
    logic [LfsrW-1:0] state_b;
    logic [ChipW-1:0] count_a;
    logic [SecIndexW-1:0] sec_index;
  } comp_start_t;

  // Configuration fields that tracking keeps in its own rows, sent with a start
  typedef struct packed {
    band_e band;
    logic data_on;
    logic pilot_on;
    logic [SecLenW-1:0] data_sec_len;
    logic [SecLenW-1:0] pilot_sec_len;
  } track_start_t;

  typedef struct packed {
    chan_op_e op;
    chan_t chan;
    gen_t gen;
    sample_index_t start_index;
    logic signed [CarrFreqW-1:0] carr_freq;
    logic signed [CarrRateW-1:0] carr_rate;
    logic [CodeFreqW-1:0] code_freq;
    logic [ChipW-1:0] chip;
    logic [CodeFracW-1:0] code_frac;
    comp_start_t data;
    comp_start_t pilot;
    track_start_t track;
    sec_correction_t data_corr;
    sec_correction_t pilot_corr;
    aid_terms_t aid;
  } chan_cmd_t;

  // Aiding record from the aiding receiver to channel control, terms at L1
  typedef struct packed {
    chan_t chan;
    aid_terms_t terms;
    logic [AidJerkW-1:0] jerk;
  } aid_req_t;

  // Source channel state at the first sample of its next primary epoch, taken by its
  // bank for a handover
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    logic running;
    sample_index_t index;
    logic [EpochW-1:0] epoch;
    logic signed [CarrFreqW-1:0] carr_freq;
    logic signed [CarrRateW-1:0] carr_rate;
    logic [SecIndexW-1:0] data_sec_index;
    logic data_sec_sync;
    logic [SecIndexW-1:0] pilot_sec_index;
    logic pilot_sec_sync;
  } capture_t;

  // Lock and sync state of one channel, for a handover
  localparam int unsigned BitPhaseW = 5;

  typedef struct packed {
    logic tracking;
    logic sec_sync;
    logic bit_sync;
    logic [BitPhaseW-1:0] bit_period;
    logic [BitPhaseW-1:0] bit_phase;
  } sync_view_t;

  // Epoch dump
  typedef enum logic [3:0] {
    TapDataVe = 4'd0,
    TapDataE = 4'd1,
    TapDataP = 4'd2,
    TapDataL = 4'd3,
    TapDataVl = 4'd4,
    TapPilotVe = 4'd5,
    TapPilotE = 4'd6,
    TapPilotP = 4'd7,
    TapPilotL = 4'd8,
    TapPilotVl = 4'd9,
    TapDataHalf = 4'd10,
    TapPilotHalf = 4'd11
  } tap_e;

  typedef struct packed {
    logic signed [AccW-1:0] i;
    logic signed [AccW-1:0] q;
  } cplx_acc_t;

  typedef struct packed {
    logic [SecIndexW-1:0] sec_index;
    logic sec_chip;
    logic sec_sync;
  } comp_dump_t;

  typedef struct packed {
    chan_t chan;
    gen_t gen;
    sample_index_t index;
    logic [EpochW-1:0] epoch;
    logic partial;
    logic record_en;
    comp_dump_t data;
    comp_dump_t pilot;
    logic aid_on;
    logic signed [AidFreqW-1:0] aid_freq;
    logic signed [AidRateW-1:0] aid_rate;
    cplx_acc_t [NumTaps-1:0] acc;
  } epoch_dump_t;

  // NCO update from tracking to the banks
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    sample_index_t apply_index;
    logic signed [CarrFreqW-1:0] carr_freq;
    logic signed [CarrRateW-1:0] carr_rate;
    logic [CodeFreqW-1:0] code_freq;
    logic aid_on;
    sec_correction_t data_corr;
    sec_correction_t pilot_corr;
  } nco_update_t;

  // Discriminator stream inside tracking
  localparam int unsigned DiscrimInW = 32;
  localparam int unsigned DiscrimOutW = 16;
  localparam int unsigned DiscrimTagW = 16;

  typedef struct packed {
    logic [DiscrimTagW-1:0] tag;
    logic signed [DiscrimInW-1:0] ip;
    logic signed [DiscrimInW-1:0] qp;
    logic signed [DiscrimInW-1:0] cross_sum;
    logic signed [DiscrimInW-1:0] dot_sum;
    logic signed [DiscrimInW-1:0] ei;
    logic signed [DiscrimInW-1:0] eq;
    logic signed [DiscrimInW-1:0] li;
    logic signed [DiscrimInW-1:0] lq;
  } discrim_in_t;

  typedef struct packed {
    logic [DiscrimTagW-1:0] tag;
    logic signed [DiscrimOutW-1:0] phase;
    logic signed [DiscrimOutW-1:0] freq;
    logic signed [DiscrimOutW-1:0] code;
    logic [DiscrimInW-1:0] mag_e;
    logic [DiscrimInW-1:0] mag_l;
  } discrim_out_t;

  // Channel state seen by registers and measurements
  typedef enum logic [1:0] {
    ChanIdle = 2'd0,
    ChanArmed = 2'd1,
    ChanRunning = 2'd2
  } chan_state_e;

  typedef struct packed {
    chan_state_e state;
    gen_t gen;
    logic start_late;
    logic aid_on;
    logic [EpochW-1:0] epoch;
    logic [ChipW-1:0] chip;
    logic [CodeFracW-1:0] code_frac;
    logic [CarrCycleW-1:0] carr_cycles;
    logic [CarrPhaseW-1:0] carr_phase;
    logic signed [CarrFreqW-1:0] carr_freq;
    logic [CodeFreqW-1:0] code_freq;
    logic [SecIndexW-1:0] data_sec_index;
    logic [SecIndexW-1:0] pilot_sec_index;
  } chan_status_t;

  typedef struct packed {
    logic running;
    gen_t gen;
    logic [SpacingW-1:0] very_early_spacing;
    logic [EpochW-1:0] epoch;
    logic [ChipW-1:0] chip;
    logic [CodeFracW-1:0] code_frac;
    logic [CarrCycleW-1:0] carr_cycles;
    logic [CarrPhaseW-1:0] carr_phase;
    logic signed [CarrFreqW-1:0] carr_freq;
    logic [LockStatusW-1:0] lock_status;
  } meas_shadow_t;

  // Code RAM ports
  typedef struct packed {
    logic [CramAddrW-1:0] addr;
    logic [CramTagW-1:0] tag;
  } cram_read_t;

  typedef struct packed {
    logic [CramDataW-1:0] data;
    logic [CramTagW-1:0] tag;
  } cram_rdata_t;

  // Register bus between the AXI4-Lite or APB slave and the units
  typedef struct packed {
    logic valid;
    logic write;
    logic [RegAddrW-1:0] addr;
    logic [RegDataW-1:0] wdata;
  } reg_req_t;

  typedef struct packed {
    logic ready;
    logic error;
    logic [RegDataW-1:0] rdata;
  } reg_rsp_t;

  // Register regions
  localparam logic [RegAddrW-1:0] RegionGlobal = 20'h00000;
  localparam logic [RegAddrW-1:0] RegionInputCond = 20'h01000;
  localparam logic [RegAddrW-1:0] RegionMeasDma = 20'h02000;
  localparam logic [RegAddrW-1:0] RegionAcq = 20'h03000;
  localparam logic [RegAddrW-1:0] RegionTrackGlobal = 20'h04000;
  localparam logic [RegAddrW-1:0] RegionGain = 20'h05000;
  localparam logic [RegAddrW-1:0] RegionLock = 20'h06000;
  localparam logic [RegAddrW-1:0] RegionAid = 20'h07000;
  localparam logic [RegAddrW-1:0] RegionChannel = 20'h10000;
  localparam logic [RegAddrW-1:0] RegionTrackChannel = 20'h20000;
  localparam logic [RegAddrW-1:0] RegionLockChannel = 20'h30000;
  localparam logic [RegAddrW-1:0] RegionCodeRam = 20'h40000;
  localparam logic [RegAddrW-1:0] RegionGainChannel = 20'h50000;

  // Every unit answers a register access within this many cycles
  localparam int unsigned RegAnswerCycles = 64;

  // Interrupt sources, one sticky status bit each
  typedef enum int unsigned {
    IrqSampleTiming = 0,
    IrqDumpOverflow = 1,
    IrqUpdateLate = 2,
    IrqStartLate = 3,
    IrqMeasRecord = 4,
    IrqRingThreshold = 5,
    IrqDmaError = 6,
    IrqRingOverrun = 7,
    IrqMeasOverrun = 8,
    IrqDumpRecordDrop = 9,
    IrqAidDrop = 10,
    IrqModeChange = 11,
    IrqHandoverRefused = 12,
    IrqAcqDone = 13,
    IrqGainLimit = 14,
    IrqLockEvent = 15,
    IrqNotch = 16,
    IrqRecordFifo = 17
  } irq_bit_e;

  localparam int unsigned NumIrq = 18;

endpackage
