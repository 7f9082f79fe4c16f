// Formal harness of the generation checker of lgn_lock, every input free
module lgn_lock_gen_formal
  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import lgn_lock_pkg::*;
#(
    parameter int unsigned NumChannels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   epoch_valid_i,
    input epoch_obs_t             epoch_obs_i,
    input logic                   itv_valid_i,
    input interval_obs_t          itv_obs_i,
    input logic                   cmd_valid_i,
    input chan_cmd_t              cmd_i,
    input logic [NumChannels-1:0] adaptive_i,
    input logic                   sync_ready_i,
    input logic                   hold_valid_i,
    input hold_result_t           hold_i,
    input reg_req_t               reg_req_i
);

  logic sync_valid, mode_valid, gain_status_valid, lock_event, mode_change;
  sync_event_t sync;
  mode_event_t mode;
  logic step_valid;
  freq_step_t step;
  gain_status_t gain_status;
  lock_flags_t [NumChannels-1:0] lock_flags;
  reg_rsp_t reg_rsp;

  lgn_lock #(
      .NumChannels(NumChannels)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .epoch_valid_i      (epoch_valid_i),
      .epoch_obs_i        (epoch_obs_i),
      .itv_valid_i        (itv_valid_i),
      .itv_obs_i          (itv_obs_i),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_i              (cmd_i),
      .adaptive_i         (adaptive_i),
      .hold_valid_i       (hold_valid_i),
      .hold_i             (hold_i),
      .sync_valid_o       (sync_valid),
      .sync_o             (sync),
      .sync_ready_i       (sync_ready_i),
      .mode_valid_o       (mode_valid),
      .mode_o             (mode),
      .step_valid_o       (step_valid),
      .step_o             (step),
      .gain_status_valid_o(gain_status_valid),
      .gain_status_o      (gain_status),
      .lock_flags_o       (lock_flags),
      .reg_req_i          (reg_req_i),
      .reg_rsp_o          (reg_rsp),
      .lock_event_o       (lock_event),
      .mode_change_o      (mode_change)
  );

  // The same taps as the testbench's bind
  lgn_lock_gen_props #(
      .NumChannels(NumChannels)
  ) u_props (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_i              (cmd_i),
      .epoch_valid_i      (epoch_valid_i),
      .epoch_obs_i        (epoch_obs_i),
      .itv_valid_i        (itv_valid_i),
      .itv_obs_i          (itv_obs_i),
      .hold_take_i        (u_dut.hold_take),
      .hold_i             (hold_i),
      .epoch_row_we_i     (u_dut.u_epoch.row_we),
      .epoch_row_item_i   (u_dut.u_epoch.item_q[7]),
      .prompt_we_i        (u_dut.u_epoch.prompt_we),
      .prompt_item_i      (u_dut.u_epoch.item_q[1]),
      .epoch_fresh_i      (u_dut.u_epoch.fresh_q),
      .mode_row_we_i      (u_dut.u_mode.row_we),
      .mode_row_chan_i    (u_dut.u_mode.item_q[11].chan),
      .mode_row_gen_i     (u_dut.u_mode.item_q[11].gen),
      .mode_fresh_i       (u_dut.u_mode.fresh_q),
      .sec_request_i      (u_dut.u_epoch.u_sec.decide_i &&
                           (u_dut.u_epoch.u_sec.sec_found10_q || u_dut.u_epoch.u_sec.sec_lost10_q)),
      .sec_request_item_i (u_dut.u_epoch.item_q[10]),
      .epoch_take_i       (u_dut.epoch_take),
      .epoch_res_i        (u_dut.epoch_res),
      .itv_take_i         (u_dut.itv_take),
      .itv_res_i          (u_dut.itv_res),
      .epoch_events_i     (u_dut.epoch_events),
      .itv_events_i       (u_dut.itv_events),
      .sync_push_i        (u_dut.sync_push),
      .sync_event_i       (u_dut.sync_push_event),
      .gain_status_valid_o(gain_status_valid),
      .gain_status_o      (gain_status),
      .mode_valid_o       (mode_valid),
      .mode_o             (mode),
      .step_valid_o       (step_valid),
      .step_o             (step),
      .table_i            (u_dut.state_q)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

endmodule
