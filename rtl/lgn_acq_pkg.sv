// Widths, configuration and pipeline records of the acquisition engine
package lgn_acq_pkg;

  import lgn_pkg::*;
  import lgn_bank_pkg::code_state_t;

  // Lanes and the broadcast tree
  localparam int unsigned NumLanes = 512;
  localparam int unsigned LaneW = 9;
  localparam int unsigned GroupLanes = 8;
  localparam int unsigned NumGroups = NumLanes / GroupLanes;
  localparam int unsigned TreeFanout = 8;
  localparam int unsigned NumBranches = NumGroups / TreeFanout;

  // Snapshot
  localparam int unsigned SnapWords = 10240;
  localparam int unsigned SnapAddrW = 14;
  localparam int unsigned SnapDataW = 32;
  localparam int unsigned SnapSamplesW = 16;
  localparam int unsigned FullCapture = 10230;

  // Capture arithmetic
  localparam int unsigned MixW = 8;
  localparam int unsigned DumpSumW = 16;
  localparam int unsigned RateW = 32;
  localparam int unsigned ShiftW = 4;
  localparam logic [RateW-1:0] MinRate = 32'h0800_0000;
  localparam logic [RateW-1:0] DefaultRate = 32'd183072981;

  // Search arithmetic. A wiped sample is at most 112 in magnitude and a coherent
  // interval at most 40,960 samples, so 112 x 40,960 < 2^23 fits the 24-bit sums.
  localparam int unsigned WipedW = 8;
  localparam int unsigned CohAccW = 24;
  localparam int unsigned SquareInW = 16;
  localparam int unsigned NcW = 32;
  localparam int unsigned CohLenW = 16;
  localparam int unsigned NcCountW = 8;
  localparam int unsigned BinW = 8;
  localparam int unsigned BlockW = ChipW - 8;
  localparam int unsigned CellW = ChipW + 1;
  localparam int unsigned DoppW = 32;
  localparam int unsigned RatioW = 8;
  localparam int unsigned MinCohLen = 1024;
  localparam int unsigned MaxCohLen = 4 * SnapWords;
  localparam int unsigned MinCodeLen = 8;
  localparam int unsigned PrimeCycles = NumLanes;

  // Cycles from a sample's issue in the sequencer to its use in the lanes
  localparam int unsigned LaneDelay = 5;

  // Squarer stages between the dump chain head and the ring head
  localparam int unsigned SquareDelay = 3;

  typedef enum logic [1:0] {
    AcqIdle = 2'd0,
    AcqCapture = 2'd1,
    AcqSearch = 2'd2
  } acq_state_e;

  typedef struct packed {
    logic [SnapAddrW-1:0] cap_len;
    logic [RateW-1:0] rate;
    logic [ShiftW-1:0] cap_shift;
  } cap_cfg_t;

  typedef struct packed {
    logic [ChipW-1:0] code_len;
    comp_cfg_t code;
    logic [CohLenW-1:0] coh_len;
    logic [NcCountW-1:0] nc_count;
    logic signed [DoppW-1:0] dopp_start;
    logic signed [DoppW-1:0] dopp_step;
    logic [BinW-1:0] dopp_count;
    logic [ShiftW-1:0] sq_shift;
    logic [RatioW-1:0] ratio;
  } search_cfg_t;

  typedef struct packed {
    logic [NcW-1:0] peak;
    logic [CellW-1:0] peak_cell;
    logic [BinW-1:0] peak_bin;
    logic signed [DoppW-1:0] peak_freq;
    logic [NcW-1:0] second;
    logic [CellW-1:0] second_cell;
    logic pass;
  } acq_result_t;

  // Replica generator position: code state, chip and the half within the chip
  typedef struct packed {
    code_state_t code;
    logic [ChipW-1:0] chip;
    logic half;
  } replica_state_t;

  typedef enum logic {
    WordCur  = 1'b0,
    WordNext = 1'b1
  } word_kind_e;

  typedef struct packed {
    logic [4:0] spare;
    word_kind_e kind;
    logic [1:0] epoch;
  } acq_tag_t;

  // Lane controls that travel with each sample through the broadcast tree
  typedef struct packed {
    logic valid;
    logic last;
    logic dump_shift;
    logic ring_shift;
    logic save_block0;
    logic save_next;
    logic load_block0;
    logic load_next;
    logic signed [WipedW-1:0] wiped_i;
    logic signed [WipedW-1:0] wiped_q;
  } lane_ctl_t;

  // Ring head controls and the cell that leaves the ring
  typedef struct packed {
    logic shift;
    logic rotate;
    logic first;
    logic last;
    logic [LaneW-1:0] lane;
    logic [BlockW-1:0] block;
    logic [BinW-1:0] bin;
    logic bin_start;
    logic bin_end;
    logic final_cell;
  } ring_ctl_t;

  typedef struct packed {
    logic valid;
    logic in_range;
    logic [NcW-1:0] value;
    logic [CellW-1:0] position;
    logic [BinW-1:0] bin;
    logic bin_start;
    logic bin_end;
    logic final_cell;
  } cell_t;

endpackage
