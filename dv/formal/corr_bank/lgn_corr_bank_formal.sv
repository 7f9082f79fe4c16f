// Formal harness of lgn_corr_bank, every input free
module lgn_corr_bank_formal
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sample_bus_t                                       bus_i,
    input logic        [SlotW-1:0]                           slot_i,
    input logic                                              slot_valid_i,
    input cfg_req_t                                          cfg_req_i,
    input logic        [MaxBands-1:0][CarrFreqW-1:0]         band_if_i,
    input logic                                              cmd_valid_i,
    input chan_cmd_t                                         cmd_i,
    input logic                                              update_valid_i,
    input nco_update_t                                       update_i,
    input logic                                              meas_latch_i,
    input logic        [SlotsPerBank-1:0][LockStatusW-1:0]   lock_status_i,
    input logic                                              cram_gnt_i,
    input logic                                              cram_rvalid_i,
    input cram_rdata_t                                       cram_rdata_i
);

  cfg_rsp_t cfg_rsp;
  meas_shadow_t [SlotsPerBank-1:0] shadow;
  chan_status_t [SlotsPerBank-1:0] status;
  logic dump_valid, capture_valid, cram_req;
  epoch_dump_t dump;
  capture_t capture;
  cram_read_t cram_read;
  logic update_late, update_stale, start_late;

  lgn_corr_bank u_dut (
      .clk_i,
      .rst_ni,
      .bus_i,
      .slot_i,
      .slot_valid_i,
      .cfg_req_i,
      .cfg_rsp_o      (cfg_rsp),
      .band_if_i,
      .cmd_valid_i,
      .cmd_i,
      .update_valid_i,
      .update_i,
      .meas_latch_i,
      .lock_status_i,
      .shadow_o       (shadow),
      .status_o       (status),
      .dump_valid_o   (dump_valid),
      .dump_o         (dump),
      .capture_valid_o(capture_valid),
      .capture_o      (capture),
      .cram_req_o     (cram_req),
      .cram_read_o    (cram_read),
      .cram_gnt_i,
      .cram_rvalid_i,
      .cram_rdata_i,
      .update_late_o  (update_late),
      .update_stale_o (update_stale),
      .start_late_o   (start_late)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

endmodule
