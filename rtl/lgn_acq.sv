// Acquisition engine of the L1 band. A capture fills the snapshot RAM with the
// mixed-down and resampled input, and a search replays it through 512
// correlation lanes once per Doppler bin and block of code phases. The
// snapshot RAM has one port, which the capture, the search and the host
// window use in turn according to the engine's state.
`include "lgn_assert.svh"

module lgn_acq
  import lgn_pkg::*;
  import lgn_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        sample_valid_i,
    input iq4_t                        sample_i,
    input sample_index_t               sample_index_i,
    input logic signed [CarrFreqW-1:0] if_l1_i,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output logic        cram_req_o,
    output cram_read_t  cram_read_o,
    input  logic        cram_gnt_i,
    input  logic        cram_rvalid_i,
    input  cram_rdata_t cram_rdata_i,

    output logic done_o
);

  // Registers and commands
  cap_cfg_t cap_cfg;
  search_cfg_t search_cfg;
  acq_state_e state;
  logic cap_start, search_start, abort;
  logic cap_first, cap_done, search_done;
  sample_index_t cap_index;
  acq_result_t result;
  logic host_req, host_we;
  logic [SnapAddrW-1:0] host_addr;
  logic [SnapDataW-1:0] host_wdata;
  logic [NcW-1:0] ring_head;
  logic rotate;
  logic [SnapDataW-1:0] snap_rdata;

  lgn_acq_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp_o),
      .cap_cfg_o     (cap_cfg),
      .search_cfg_o  (search_cfg),
      .state_o       (state),
      .cap_start_o   (cap_start),
      .search_start_o(search_start),
      .abort_o       (abort),
      .cap_first_i   (cap_first),
      .cap_index_i   (cap_index),
      .cap_done_i    (cap_done),
      .search_done_i (search_done),
      .result_i      (result),
      .snap_req_o    (host_req),
      .snap_we_o     (host_we),
      .snap_addr_o   (host_addr),
      .snap_wdata_o  (host_wdata),
      .snap_rdata_i  (snap_rdata),
      .ring_head_i   (ring_head),
      .rotate_o      (rotate),
      .done_o        (done_o)
  );

  // Capture
  logic cap_write;
  logic [SnapAddrW-1:0] cap_addr;
  logic [SnapDataW-1:0] cap_data;

  lgn_acq_capture u_capture (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (cap_start),
      .abort_i       (abort),
      .cfg_i         (cap_cfg),
      .if_i          (if_l1_i),
      .sample_valid_i(sample_valid_i),
      .sample_i      (sample_i),
      .sample_index_i(sample_index_i),
      .first_o       (cap_first),
      .first_index_o (cap_index),
      .write_o       (cap_write),
      .write_addr_o  (cap_addr),
      .write_data_o  (cap_data),
      .done_o        (cap_done)
  );

  // Snapshot RAM, shared by state
  logic search_read;
  logic [SnapAddrW-1:0] search_addr;
  logic snap_req, snap_we;
  logic [SnapAddrW-1:0] snap_addr;
  logic [SnapDataW-1:0] snap_wdata;

  always_comb begin
    snap_req = host_req;
    snap_we = host_we;
    snap_addr = host_addr;
    snap_wdata = host_wdata;
    if (state == AcqCapture) begin
      snap_req = cap_write;
      snap_we = 1'b1;
      snap_addr = cap_addr;
      snap_wdata = cap_data;
    end else if (state == AcqSearch) begin
      snap_req = search_read;
      snap_we = 1'b0;
      snap_addr = search_addr;
    end
  end

  lgn_ram_sp #(
      .Depth(SnapWords),
      .Width(SnapDataW)
  ) u_snapshot (
      .clk_i  (clk_i),
      .req_i  (snap_req),
      .we_i   (snap_we),
      .addr_i (snap_addr),
      .wdata_i(snap_wdata),
      .rdata_o(snap_rdata)
  );

  // Search sequencer and replica
  logic replica_start, replica_ready, replica_step, replica_bit;
  logic replica_save0, replica_save1, replica_load0, replica_load1;
  lane_ctl_t root;
  logic sr_in;
  ring_ctl_t ring_ctl;
  logic search_busy;

  lgn_acq_search u_search (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (search_cfg),
      .start_i        (search_start),
      .abort_i        (abort),
      .done_i         (search_done),
      .rotate_i       (rotate),
      .snap_req_o     (search_read),
      .snap_addr_o    (search_addr),
      .snap_rdata_i   (snap_rdata),
      .replica_start_o(replica_start),
      .replica_ready_i(replica_ready),
      .replica_step_o (replica_step),
      .replica_save0_o(replica_save0),
      .replica_save1_o(replica_save1),
      .replica_load0_o(replica_load0),
      .replica_load1_o(replica_load1),
      .replica_bit_i  (replica_bit),
      .root_o         (root),
      .sr_in_o        (sr_in),
      .ring_o         (ring_ctl),
      .busy_o         (search_busy)
  );

  lgn_acq_replica u_replica (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (search_cfg),
      .start_i      (replica_start),
      .abort_i      (abort),
      .ready_o      (replica_ready),
      .step_i       (replica_step),
      .save0_i      (replica_save0),
      .save1_i      (replica_save1),
      .load0_i      (replica_load0),
      .load1_i      (replica_load1),
      .bit_o        (replica_bit),
      .cram_req_o   (cram_req_o),
      .cram_read_o  (cram_read_o),
      .cram_gnt_i   (cram_gnt_i),
      .cram_rvalid_i(cram_rvalid_i),
      .cram_rdata_i (cram_rdata_i)
  );

  // Lanes, squarer and peak search
  logic signed [CohAccW-1:0] dump_head_i, dump_head_q;
  logic [NcW-1:0] ring_tail;
  ring_ctl_t cell_ctl;
  logic [NcW-1:0] cell_value;
  logic clear;

  assign clear = search_start || abort;

  lgn_acq_lanes u_lanes (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .root_i       (root),
      .sr_in_i      (sr_in),
      .dump_head_i_o(dump_head_i),
      .dump_head_q_o(dump_head_q),
      .ring_head_o  (ring_head),
      .ring_tail_i  (ring_tail)
  );

  lgn_acq_power u_power (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .sq_shift_i   (search_cfg.sq_shift),
      .dump_head_i_i(dump_head_i),
      .dump_head_q_i(dump_head_q),
      .ring_head_i  (ring_head),
      .ring_i       (ring_ctl),
      .ring_tail_o  (ring_tail),
      .cell_ctl_o   (cell_ctl),
      .cell_value_o (cell_value)
  );

  lgn_acq_peak u_peak (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .cfg_i       (search_cfg),
      .cell_ctl_i  (cell_ctl),
      .cell_value_i(cell_value),
      .done_o      (search_done),
      .result_o    (result)
  );

  // Assertions
  `LGN_ASSERT_NEVER(a_capture_write_idle, cap_write && state != AcqCapture)
  `LGN_ASSERT_NEVER(a_search_read_idle, search_read && state != AcqSearch)
  `LGN_ASSERT_NEVER(a_host_busy, host_req && state != AcqIdle)
  `LGN_ASSERT(a_sequencer_idle, state == AcqIdle |-> !search_busy)
  `LGN_ASSERT_KNOWN(a_done_known, done_o)

endmodule
