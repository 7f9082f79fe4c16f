// Tracking loops: loop engine, its registers, the lock and quality unit and the
// gain unit. The loop engine sends epoch and interval observations to the lock
// unit, which returns sync and mode events and feeds the gain unit, whose sets
// land in the loop engine's pending slots. Register accesses are passed to one
// unit by region.
`include "lgn_assert.svh"

module lgn_tracking
  import lgn_pkg::*;
  import lgn_track_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        dump_valid_i,
    input  epoch_dump_t dump_i,
    output logic        dump_ready_o,

    input logic      cmd_valid_i,
    input chan_cmd_t cmd_i,

    input logic      aid_jerk_valid_i,
    input aid_jerk_t aid_jerk_i,

    output logic        update_valid_o,
    output nco_update_t update_o,

    output logic [NumChannels-1:0][LockStatusW-1:0] lock_status_o,

    input  chan_t      sync_chan_i,
    output sync_view_t sync_view_o,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output logic stale_dump_o,
    output logic mode_change_o,
    output logic gain_limit_o,
    output logic lock_event_o
);

  // Register regions
  typedef enum logic [1:0] {
    UnitTrack,
    UnitGain,
    UnitLock,
    UnitNone
  } reg_unit_e;

  reg_unit_e reg_unit;
  reg_req_t track_req, gain_req, lock_req;
  reg_rsp_t track_rsp, gain_rsp, lock_rsp, absent_rsp_q;
  logic absent_valid;

  always_comb begin
    reg_unit = UnitNone;
    if (reg_req_i.addr[RegAddrW-1:12] == RegionTrackGlobal[RegAddrW-1:12] ||
        reg_req_i.addr[RegAddrW-1:14] == RegionTrackChannel[RegAddrW-1:14]) begin
      reg_unit = UnitTrack;
    end else if (reg_req_i.addr[RegAddrW-1:12] == RegionGain[RegAddrW-1:12] ||
                 reg_req_i.addr[RegAddrW-1:14] == RegionGainChannel[RegAddrW-1:14]) begin
      reg_unit = UnitGain;
    end else if (reg_req_i.addr[RegAddrW-1:12] == RegionLock[RegAddrW-1:12] ||
                 reg_req_i.addr[RegAddrW-1:14] == RegionLockChannel[RegAddrW-1:14]) begin
      reg_unit = UnitLock;
    end
    track_req = reg_req_i;
    track_req.valid = reg_req_i.valid && (reg_unit == UnitTrack);
    gain_req = reg_req_i;
    gain_req.valid = reg_req_i.valid && (reg_unit == UnitGain);
    lock_req = reg_req_i;
    lock_req.valid = reg_req_i.valid && (reg_unit == UnitLock);
    absent_valid = reg_req_i.valid && (reg_unit == UnitNone);
  end

  // Addresses outside the six regions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) absent_rsp_q <= '0;
    else absent_rsp_q <= '{ready: absent_valid && !absent_rsp_q.ready, error: 1'b1, rdata: '0};
  end

  always_comb begin
    reg_rsp_o = absent_rsp_q;
    if (track_rsp.ready) reg_rsp_o = track_rsp;
    if (gain_rsp.ready) reg_rsp_o = gain_rsp;
    if (lock_rsp.ready) reg_rsp_o = lock_rsp;
  end

  // Commands seen by the registers and the sync state
  logic cmd_known, cmd_start;

  assign cmd_known = cmd_valid_i && (32'(cmd_i.chan) < NumChannels) &&
      (cmd_i.op == CmdStart || cmd_i.op == CmdStop);
  assign cmd_start = cmd_known && (cmd_i.op == CmdStart);

  // Loop engine
  track_cfg_t [NumChannels-1:0] track_cfg;
  logic [NumChannels-1:0] adaptive;
  track_start_t [NumChannels-1:0] start_row;
  logic pend_req, pend_busy;
  logic [AddrW-1:0] pend_chan;
  pending_set_t pend_rdata;
  logic [NumChannels-1:0] pend_valid;
  logic decision_valid, decision_take;
  logic [AddrW-1:0] decision_chan;
  drop_e decision_drop;
  logic status_valid;
  logic [AddrW-1:0] status_chan;
  loop_status_t status;
  gen_t [NumChannels-1:0] gen;
  logic [NumChannels-1:0] running, start_pending;
  logic epoch_valid, itv_valid;
  epoch_obs_t epoch_obs;
  interval_obs_t itv_obs;
  logic corr_take, loop_mode_change;
  logic [AddrW-1:0] corr_chan;
  sec_correction_t data_corr, pilot_corr;
  logic step_take, step_wait, step_down;
  logic [AddrW-1:0] step_chan;
  logic [NumChannels-1:0][BitPeriodW-1:0] wrap_offset;

  lgn_loop_engine #(
      .NumChannels(NumChannels)
  ) u_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dump_valid_i    (dump_valid_i),
      .dump_i          (dump_i),
      .dump_ready_o    (dump_ready_o),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_i           (cmd_i),
      .track_cfg_i     (track_cfg),
      .pend_req_o      (pend_req),
      .pend_chan_o     (pend_chan),
      .pend_rdata_i    (pend_rdata),
      .pend_valid_i    (pend_valid),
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
      .update_valid_o  (update_valid_o),
      .update_o        (update_o),
      .epoch_valid_o   (epoch_valid),
      .epoch_obs_o     (epoch_obs),
      .itv_valid_o     (itv_valid),
      .itv_obs_o       (itv_obs),
      .corr_take_o     (corr_take),
      .corr_chan_o     (corr_chan),
      .data_corr_i     (data_corr),
      .pilot_corr_i    (pilot_corr),
      .step_take_o     (step_take),
      .step_chan_o     (step_chan),
      .step_wait_i     (step_wait),
      .step_down_i     (step_down),
      .stale_dump_o    (stale_dump_o),
      .mode_change_o   (loop_mode_change),
      .wrap_offset_o   (wrap_offset)
  );

  // Lock and quality
  logic sync_valid, sync_ready, mode_valid, step_valid, gain_status_valid, lock_mode_change;
  sync_event_t sync_event;
  mode_event_t mode_event;
  freq_step_t step_event;
  gain_status_t gain_status;
  logic hold_valid;
  hold_result_t hold;
  lock_flags_t [NumChannels-1:0] lock_flags;

  lgn_lock #(
      .NumChannels(NumChannels)
  ) u_lock (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .epoch_valid_i      (epoch_valid),
      .epoch_obs_i        (epoch_obs),
      .itv_valid_i        (itv_valid),
      .itv_obs_i          (itv_obs),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_i              (cmd_i),
      .adaptive_i         (adaptive),
      .sync_valid_o       (sync_valid),
      .sync_o             (sync_event),
      .sync_ready_i       (sync_ready),
      .mode_valid_o       (mode_valid),
      .mode_o             (mode_event),
      .step_valid_o       (step_valid),
      .step_o             (step_event),
      .gain_status_valid_o(gain_status_valid),
      .gain_status_o      (gain_status),
      .hold_valid_i       (hold_valid),
      .hold_i             (hold),
      .lock_flags_o       (lock_flags),
      .reg_req_i          (lock_req),
      .reg_rsp_o          (lock_rsp),
      .lock_event_o       (lock_event_o),
      .mode_change_o      (lock_mode_change)
  );

  assign mode_change_o = loop_mode_change || lock_mode_change;

  // Gain unit
  logic result_valid, result_ready;
  gain_result_t result;

  lgn_gain #(
      .NumChannels(NumChannels)
  ) u_gain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .status_valid_i(gain_status_valid),
      .status_i      (gain_status),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_i         (cmd_i),
      .jerk_valid_i  (aid_jerk_valid_i),
      .jerk_i        (aid_jerk_i),
      .result_valid_o(result_valid),
      .result_o      (result),
      .result_ready_i(result_ready),
      .hold_valid_o  (hold_valid),
      .hold_o        (hold),
      .reg_req_i     (gain_req),
      .reg_rsp_o     (gain_rsp),
      .limit_o       (gain_limit_o)
  );

  // Sync, mode-machine state and corrections from the lock unit
  logic [NumChannels-1:0] lock_bit_sync;
  logic [NumChannels-1:0][BitPeriodW-1:0] lock_bit_phase;
  logic [NumChannels-1:0] sec_clear;
  chan_mode_e [NumChannels-1:0] mode_state;

  lgn_track_sync #(
      .NumChannels(NumChannels)
  ) u_sync (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sync_valid_i(sync_valid),
      .sync_i      (sync_event),
      .sync_ready_o(sync_ready),
      .mode_valid_i(mode_valid),
      .mode_i      (mode_event),
      .step_valid_i(step_valid),
      .step_i      (step_event),
      .cmd_valid_i (cmd_known),
      .cmd_start_i (cmd_start),
      .cmd_chan_i  (cmd_i.chan[AddrW-1:0]),
      .gen_i       (gen),
      .running_i   (running),
      .adaptive_i  (adaptive),
      .start_row_i (start_row),
      .corr_take_i (corr_take),
      .corr_chan_i (corr_chan),
      .data_corr_o (data_corr),
      .pilot_corr_o(pilot_corr),
      .step_take_i (step_take),
      .step_chan_i (step_chan),
      .step_wait_o (step_wait),
      .step_down_o (step_down),
      .bit_sync_o  (lock_bit_sync),
      .bit_phase_o (lock_bit_phase),
      .sec_clear_o (sec_clear),
      .mode_state_o(mode_state)
  );

  // Registers

  lgn_track_regs #(
      .NumChannels(NumChannels)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .reg_req_i       (track_req),
      .reg_rsp_o       (track_rsp),
      .start_valid_i   (cmd_start),
      .start_chan_i    (cmd_i.chan),
      .start_track_i   (cmd_i.track),
      .track_cfg_o     (track_cfg),
      .adaptive_o      (adaptive),
      .start_row_o     (start_row),
      .lock_bit_sync_i (lock_bit_sync),
      .lock_bit_phase_i(lock_bit_phase),
      .mode_state_i    (mode_state),
      .sec_clear_i     (sec_clear),
      .lock_flags_i    (lock_flags),
      .result_valid_i  (result_valid),
      .result_i        (result),
      .result_ready_o  (result_ready),
      .pend_req_i      (pend_req),
      .pend_chan_i     (pend_chan),
      .pend_rdata_o    (pend_rdata),
      .pend_valid_o    (pend_valid),
      .pend_busy_i     (pend_busy),
      .decision_valid_i(decision_valid),
      .decision_chan_i (decision_chan),
      .decision_take_i (decision_take),
      .decision_drop_i (decision_drop),
      .status_valid_i  (status_valid),
      .status_chan_i   (status_chan),
      .status_i        (status),
      .gen_i           (gen),
      .running_i       (running),
      .start_pending_i (start_pending),
      .wrap_offset_i   (wrap_offset),
      .sync_chan_i     (sync_chan_i),
      .sync_view_o     (sync_view_o),
      .lock_status_o   (lock_status_o)
  );


  // Register answer bound
`ifndef SYNTHESIS
  int unsigned reg_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reg_wait_q <= 0;
    else if (!reg_req_i.valid || reg_rsp_o.ready) reg_wait_q <= 0;
    else reg_wait_q <= reg_wait_q + 1;
  end
`endif

  // Assertions
  `LGN_ASSERT(a_reg_answer_bound, reg_wait_q < RegAnswerCycles)
  `LGN_ASSERT(a_reg_one_answer, $onehot0({track_rsp.ready, gain_rsp.ready, lock_rsp.ready,
                                          absent_rsp_q.ready}))
  `LGN_ASSERT_KNOWN(a_update_valid_known, update_valid_o)
  `LGN_ASSERT(a_update_rate,
              update_valid_o |=> !update_valid_o ##1 !update_valid_o ##1 !update_valid_o)
  `LGN_ASSERT_KNOWN(a_ready_known, dump_ready_o)
  `LGN_ASSERT_KNOWN(a_aid_jerk_valid_known, aid_jerk_valid_i)

endmodule
