// Formal harness of the generation checker of lgn_loop_engine, every input free
module lgn_loop_gen_formal
  import lgn_pkg::*;
  import lgn_track_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         dump_valid_i,
    input epoch_dump_t                  dump_i,
    input logic                         cmd_valid_i,
    input chan_cmd_t                    cmd_i,
    input track_cfg_t [NumChannels-1:0] track_cfg_i,
    input pending_set_t                 pend_rdata_i,
    input logic [NumChannels-1:0]       pend_valid_i,
    input sec_correction_t              data_corr_i,
    input sec_correction_t              pilot_corr_i,
    input logic                         step_wait_i,
    input logic                         step_down_i
);

  logic dump_ready, pend_req, pend_busy;
  logic [AddrW-1:0] pend_chan, decision_chan, status_chan, corr_chan;
  logic decision_valid, decision_take, status_valid;
  drop_e decision_drop;
  loop_status_t status;
  gen_t [NumChannels-1:0] gen;
  logic [NumChannels-1:0] running, start_pending;
  logic update_valid, epoch_valid, itv_valid, corr_take, step_take, stale_dump, mode_change;
  logic [AddrW-1:0] step_chan;
  nco_update_t update;
  epoch_obs_t epoch_obs;
  interval_obs_t itv_obs;
  logic [NumChannels-1:0][BitPeriodW-1:0] wrap_offset;

  lgn_loop_engine #(
      .NumChannels(NumChannels)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dump_valid_i    (dump_valid_i),
      .dump_i          (dump_i),
      .dump_ready_o    (dump_ready),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_i           (cmd_i),
      .track_cfg_i     (track_cfg_i),
      .pend_req_o      (pend_req),
      .pend_chan_o     (pend_chan),
      .pend_rdata_i    (pend_rdata_i),
      .pend_valid_i    (pend_valid_i),
      .pend_busy_o     (pend_busy),
      .decision_valid_o(decision_valid),
      .decision_chan_o (decision_chan),
      .decision_take_o (decision_take),
      .decision_drop_o (decision_drop),
      .status_valid_o  (status_valid),
      .status_chan_o   (status_chan),
      .status_o        (status),
      .gen_o           (gen),
      .running_o       (running),
      .start_pending_o (start_pending),
      .update_valid_o  (update_valid),
      .update_o        (update),
      .epoch_valid_o   (epoch_valid),
      .epoch_obs_o     (epoch_obs),
      .itv_valid_o     (itv_valid),
      .itv_obs_o       (itv_obs),
      .corr_take_o     (corr_take),
      .corr_chan_o     (corr_chan),
      .data_corr_i     (data_corr_i),
      .pilot_corr_i    (pilot_corr_i),
      .step_take_o     (step_take),
      .step_chan_o     (step_chan),
      .step_wait_i     (step_wait_i),
      .step_down_i     (step_down_i),
      .stale_dump_o    (stale_dump),
      .mode_change_o   (mode_change),
      .wrap_offset_o   (wrap_offset)
  );

  lgn_loop_gen_props #(
      .NumChannels(NumChannels)
  ) u_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_i            (cmd_i),
      .gen_o            (gen),
      .running_o        (running),
      .pend_req_o       (pend_req),
      .pend_chan_o      (pend_chan),
      .pend_rdata_i     (pend_rdata_i),
      .decision_valid_o (decision_valid),
      .decision_chan_o  (decision_chan),
      .decision_take_o  (decision_take),
      .sum_row_we_i     (u_dut.u_sum.row_we),
      .sum_row_chan_i   (u_dut.u_sum.row_addr),
      .sum_row_gen_i    (u_dut.u_sum.u_fll.item11_q.gen),
      .est_row_we_i     (u_dut.u_estimator.ram_we),
      .est_row_chan_i   (u_dut.u_estimator.ram_addr),
      .est_row_gen_i    (u_dut.u_estimator.ram_wdata.gen),
      .init_pending_i   (u_dut.u_starts.init_pending_q),
      .init_head_valid_i(u_dut.u_starts.init_head_valid_q),
      .init_head_chan_i (u_dut.u_starts.init_head_q.chan),
      .init_head_gen_i  (u_dut.u_starts.init_head_q.row.gen),
      .update_valid_o   (update_valid),
      .update_o         (update),
      .itv_valid_o      (itv_valid),
      .itv_obs_o        (itv_obs),
      .epoch_valid_o    (epoch_valid),
      .epoch_obs_o      (epoch_obs),
      .step_take_o      (step_take),
      .step_chan_o      (step_chan)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

endmodule
