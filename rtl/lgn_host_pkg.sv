// Register-bus ports, counters and channel register records of the host interface
package lgn_host_pkg;

  import lgn_pkg::*;

  // Register bus ports of lgn_regs_axil, one per unit region
  typedef enum int unsigned {
    PortInputCondL1 = 0,
    PortInputCondL5 = 1,
    PortMeasDma = 2,
    PortTracking = 3,
    PortChannel = 4,
    PortCodeRam = 5,
    PortAcq = 6,
    PortAid = 7
  } reg_port_e;

  localparam int unsigned NumRegPorts = 8;

  // Target of the access in flight
  typedef enum logic [1:0] {
    TargetError  = 2'd0,
    TargetGlobal = 2'd1,
    TargetUnit   = 2'd2
  } target_e;

  // Error counters of the global block
  typedef enum int unsigned {
    CountSampleTiming = 0,
    CountDumpOverflow = 1,
    CountUpdateLate = 2,
    CountStaleUpdate = 3,
    CountStaleDump = 4
  } count_e;

  localparam int unsigned NumCounters = 5;
  localparam int unsigned CounterW = 16;
  localparam int unsigned CountIncW = 4;

  // AXI responses
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // Identification
  localparam logic [31:0] BlockId = 32'h4C47_4E53;
  localparam logic [31:0] BlockVersion = 32'h0001_0000;

  // Bits of a channel's COMMAND register
  localparam int unsigned CmdBitStart = 0;
  localparam int unsigned CmdBitStop = 1;
  localparam int unsigned CmdBitHandover = 2;
  localparam int unsigned CmdBitSecData = 8;
  localparam int unsigned CmdBitSecPilot = 9;

  // Start parameters of one channel
  typedef struct packed {
    sample_index_t start_index;
    logic signed [CarrFreqW-1:0] carr_freq;
    logic signed [CarrRateW-1:0] carr_rate;
    logic [CodeFreqW-1:0] code_freq;
    logic [ChipW-1:0] chip;
    logic [CodeFracW-1:0] code_frac;
    comp_start_t data;
    comp_start_t pilot;
  } chan_start_t;

  // Handover registers of a target channel
  typedef struct packed {
    chan_t source;
    logic [3:0] epoch_len;
    logic [7:0] skip;
    logic [31:0] offset;
  } handover_regs_t;

  // Fields of a channel's record that the handover and aiding paths read at any time.
  // Channel control keeps them in flops.
  typedef struct packed {
    track_start_t track;
    logic cfg_written;
    logic code_len_written;
    gen_t gen;
  } chan_held_t;

  // Fields of a channel's record that only a register access reads. Channel control
  // keeps them in RAM.
  typedef struct packed {
    chan_start_t start;
    handover_regs_t handover;
    logic [SecIndexW-1:0] sec_data;
    logic [SecIndexW-1:0] sec_pilot;
  } chan_stored_t;

  // Register record of one channel kept by channel control. Its configuration lives in
  // the bank that runs it. Channel control keeps only what a start sends to tracking and
  // whether CFG and CODE_LEN have been written, which a start needs.
  typedef struct packed {
    track_start_t track;
    logic cfg_written;
    logic code_len_written;
    chan_start_t start;
    handover_regs_t handover;
    logic [SecIndexW-1:0] sec_data;
    logic [SecIndexW-1:0] sec_pilot;
    gen_t gen;
  } chan_regs_t;

  // Status fields kept by the STATUS read snapshot
  typedef struct packed {
    logic [EpochW-1:0] epoch;
    logic [ChipW-1:0] chip;
    logic [CodeFracW-1:0] code_frac;
    logic [CarrCycleW-1:0] carr_cycles;
    logic [CarrPhaseW-1:0] carr_phase;
    logic signed [CarrFreqW-1:0] carr_freq;
    logic [SecIndexW-1:0] data_sec_index;
    logic [SecIndexW-1:0] pilot_sec_index;
  } status_snap_t;

endpackage
