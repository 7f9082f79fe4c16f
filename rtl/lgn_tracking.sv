// Tracking loops: loop engine and its registers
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

    output logic        update_valid_o,
    output nco_update_t update_o,

    output logic [NumChannels-1:0][LockStatusW-1:0] lock_status_o,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output logic stale_dump_o,
    output logic mode_change_o,
    output logic gain_limit_o
);

  track_cfg_t [NumChannels-1:0] track_cfg;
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

  logic cmd_start;

  assign cmd_start = cmd_valid_i && (cmd_i.op == CmdStart) && (32'(cmd_i.chan) < NumChannels);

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
      .stale_dump_o    (stale_dump_o),
      .mode_change_o   (mode_change_o)
  );

  lgn_track_regs #(
      .NumChannels(NumChannels)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp_o),
      .start_valid_i   (cmd_start),
      .start_chan_i    (cmd_i.chan),
      .start_track_i   (cmd_i.track),
      .track_cfg_o     (track_cfg),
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
      .lock_status_o   (lock_status_o)
  );

  // No gain unit in this build
  assign gain_limit_o = 1'b0;

  `LGN_ASSERT_KNOWN(a_update_valid_known, update_valid_o)
  `LGN_ASSERT(a_update_rate,
              update_valid_o |=> !update_valid_o ##1 !update_valid_o ##1 !update_valid_o)
  `LGN_ASSERT_KNOWN(a_ready_known, dump_ready_o)

endmodule
