// Per-channel registers and channel commands. An access to a channel block moves through
// select, an optional wait for the bank's configuration word, and execute, which checks
// the access, writes the channel's record back and issues any command, so commands leave
// in the order their writes complete. Records live in lgn_chan_store, the decoding in
// lgn_chan_access and the command register in lgn_chan_issue. Aiding records and the
// handover sequencer send their commands only while no register access is in progress,
// so they never pass a host command and always see its record written back.
`include "lgn_assert.svh"

module lgn_chan_ctrl
  import lgn_pkg::*;
  import lgn_host_pkg::*;
#(
    parameter int unsigned NumChannels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output cfg_req_t cfg_req_o,
    input  cfg_rsp_t cfg_rsp_i,

    output logic cmd_valid_o,
    output chan_cmd_t cmd_o,
    input chan_status_t [NumChannels-1:0] status_i,
    input logic [MaxBands-1:0][CarrFreqW-1:0] band_if_i,

    input  logic     aid_valid_i,
    input  aid_req_t aid_i,
    output logic     aid_ready_o,
    output logic     aid_accept_o,
    output logic     aid_drop_o,

    output logic                     aid_jerk_valid_o,
    output lgn_track_pkg::aid_jerk_t aid_jerk_o,

    input  logic       capture_valid_i,
    input  capture_t   capture_i,
    output chan_t      sync_chan_o,
    input  sync_view_t sync_view_i,
    output logic       handover_refused_o
);

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;

  // Access pipeline
  logic busy_q;
  logic select_q;
  logic wait_q;
  logic execute_q;
  logic write_q;
  logic [RegDataW-1:0] wdata_q;
  chan_t chan_q;
  logic chan_ok_q;
  logic [7:0] offset_q;
  reg_rsp_t rsp_q;
  logic accept;
  logic accept_ok;
  logic cfg_waiting;

  // Records and execute stage
  chan_regs_t record;
  chan_regs_t record_new;
  logic write_back;
  logic command;
  logic access_error;
  logic [RegDataW-1:0] read_data;

  // Commands
  logic split;
  logic follow;
  logic host_cmd;
  logic chan_refused;

  // Handover
  logic handover_busy;
  chan_t handover_target;
  logic handover_refused;
  logic handover_write;
  chan_t source;
  logic source_running;
  band_e source_band;
  gen_t source_gen;
  logic handover_req;
  logic handover_gnt;
  chan_cmd_t handover_cmd;

  // Aiding records
  chan_t aid_chan;
  logic aid_running;
  band_e aid_band;
  gen_t aid_gen;
  logic aid_take;
  chan_cmd_t aid_cmd;

  // Accept
  assign accept = reg_req_i.valid && !busy_q && !rsp_q.ready && !handover_gnt && !aid_take;
  assign accept_ok = (reg_req_i.addr[RegAddrW-1:16] == RegionChannel[RegAddrW-1:16]) &&
      (reg_req_i.addr[15:8+ChanW] == '0) && (32'(reg_req_i.addr[8+:ChanW]) < NumChannels);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      select_q <= 1'b0;
      wait_q <= 1'b0;
      execute_q <= 1'b0;
      write_q <= 1'b0;
      wdata_q <= '0;
      offset_q <= '0;
      chan_q <= '0;
      chan_ok_q <= 1'b0;
    end else begin
      select_q  <= accept;
      wait_q    <= (select_q || wait_q) && cfg_waiting;
      execute_q <= (select_q || wait_q) && !cfg_waiting;
      if (accept) begin
        busy_q <= 1'b1;
        write_q <= reg_req_i.write;
        wdata_q <= reg_req_i.wdata;
        offset_q <= reg_req_i.addr[7:0];
        chan_q <= accept_ok ? reg_req_i.addr[8+:ChanW] : '0;
        chan_ok_q <= accept_ok;
      end
      if (rsp_q.ready) busy_q <= 1'b0;
    end
  end

  // Records
  lgn_chan_store #(
      .NumChannels(NumChannels)
  ) u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .read_i          (accept && accept_ok),
      .read_index_i    (reg_req_i.addr[8+:IndexW]),
      .select_i        (select_q),
      .chan_i          (chan_q),
      .record_o        (record),
      .write_i         (write_back),
      .record_i        (record_new),
      .gen_write_i     (handover_gnt && handover_cmd.op == CmdStart),
      .gen_chan_i      (handover_cmd.chan),
      .gen_i           (handover_cmd.gen),
      .status_i        (status_i),
      .source_i        (source),
      .source_running_o(source_running),
      .source_band_o   (source_band),
      .source_gen_o    (source_gen),
      .aid_chan_i      (aid_chan),
      .aid_running_o   (aid_running),
      .aid_band_o      (aid_band),
      .aid_gen_o       (aid_gen)
  );

  // Check and write
  lgn_chan_access #(
      .NumChannels(NumChannels)
  ) u_access (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .accept_i         (accept && accept_ok),
      .accept_offset_i  (reg_req_i.addr[7:0]),
      .accept_chan_i    (reg_req_i.addr[8+:ChanW]),
      .select_i         (select_q),
      .execute_i        (execute_q),
      .write_i          (write_q),
      .offset_i         (offset_q),
      .wdata_i          (wdata_q),
      .chan_i           (chan_q),
      .chan_ok_i        (chan_ok_q),
      .cfg_req_o        (cfg_req_o),
      .cfg_rsp_i        (cfg_rsp_i),
      .cfg_waiting_o    (cfg_waiting),
      .record_i         (record),
      .status_i         (status_i),
      .refused_i        (chan_refused),
      .handover_busy_i  (handover_busy),
      .handover_target_i(handover_target),
      .record_o         (record_new),
      .write_back_o     (write_back),
      .command_o        (command),
      .error_o          (access_error),
      .read_data_o      (read_data)
  );

  // Commands
  lgn_chan_issue #(
      .NumChannels(NumChannels)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .execute_i         (execute_q),
      .command_i         (command),
      .bits_i            (wdata_q),
      .chan_i            (chan_q),
      .start_i           (record.start),
      .track_i           (record.track),
      .gen_i             (record.gen),
      .new_gen_i         (record_new.gen),
      .sec_data_i        (record.sec_data),
      .sec_pilot_i       (record.sec_pilot),
      .split_o           (split),
      .follow_o          (follow),
      .host_cmd_o        (host_cmd),
      .handover_write_o  (handover_write),
      .refused_o         (chan_refused),
      .handover_gnt_i    (handover_gnt),
      .handover_cmd_i    (handover_cmd),
      .handover_refused_i(handover_refused),
      .handover_target_i (handover_target),
      .aid_take_i        (aid_take),
      .aid_running_i     (aid_running),
      .aid_cmd_i         (aid_cmd),
      .cmd_valid_o       (cmd_valid_o),
      .cmd_o             (cmd_o)
  );

  // Handover sequencer
  assign handover_gnt = handover_req && !busy_q;

  lgn_handover #(
      .NumChannels(NumChannels)
  ) u_handover (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (handover_write),
      .target_i        (chan_q),
      .target_regs_i   (record),
      .busy_o          (handover_busy),
      .target_o        (handover_target),
      .refused_o       (handover_refused),
      .source_o        (source),
      .source_running_i(source_running),
      .source_band_i   (source_band),
      .source_gen_i    (source_gen),
      .host_cmd_i      (host_cmd),
      .host_chan_i     (chan_q),
      .band_if_i       (band_if_i),
      .capture_valid_i (capture_valid_i),
      .capture_i       (capture_i),
      .sync_chan_o     (sync_chan_o),
      .sync_view_i     (sync_view_i),
      .cmd_req_o       (handover_req),
      .cmd_o           (handover_cmd),
      .cmd_gnt_i       (handover_gnt)
  );

  assign handover_refused_o = handover_refused;

  // Aiding records, decided against the channel's state in a free cycle
  lgn_aid_cmd u_aid_cmd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .aid_valid_i (aid_valid_i),
      .aid_i       (aid_i),
      .aid_ready_o (aid_ready_o),
      .free_i      (!busy_q && !handover_req),
      .chan_o      (aid_chan),
      .running_i   (aid_running),
      .band_i      (aid_band),
      .gen_i       (aid_gen),
      .take_o      (aid_take),
      .cmd_o       (aid_cmd),
      .accept_o    (aid_accept_o),
      .drop_o      (aid_drop_o),
      .jerk_valid_o(aid_jerk_valid_o),
      .jerk_o      (aid_jerk_o)
  );

  // Answer. A start or stop with a correction answers after the correction has left.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= 1'b0;
      if (execute_q && !split) begin
        rsp_q.ready <= 1'b1;
        rsp_q.error <= access_error;
        rsp_q.rdata <= read_data;
      end else if (follow) begin
        rsp_q.ready <= 1'b1;
        rsp_q.error <= 1'b0;
        rsp_q.rdata <= '0;
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  `LGN_ASSERT_KNOWN(a_req_valid_known, reg_req_i.valid)
  `LGN_ASSERT_STABLE(a_req_stable, reg_req_i.valid, reg_rsp_o.ready, reg_req_i)
  `LGN_ASSERT(a_rsp_requested, reg_rsp_o.ready |-> reg_req_i.valid && busy_q)
  `LGN_ASSERT(a_one_stage, $onehot0({select_q, wait_q, execute_q, follow}))
  `LGN_ASSERT(a_stage_busy, (select_q || wait_q || execute_q || follow) |-> busy_q)
  `LGN_ASSERT(a_jerk_with_aid, aid_jerk_valid_o |-> cmd_valid_o && cmd_o.op == CmdAid)

endmodule
