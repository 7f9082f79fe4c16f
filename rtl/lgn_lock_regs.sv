// Lock unit registers: global settings, per-channel configuration, state,
// lock time and sticky events. LOCK_TIME lives in the mode RAM and is read
// through a free cycle of the interval pipeline's grid.
`include "lgn_assert.svh"

module lgn_lock_regs
  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import lgn_lock_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output lock_cfg_t                             cfg_o,
    output logic      [NumChannels-1:0][EpochLenW-1:0] epoch_len_o,
    output logic      [NumChannels-1:0]                one_o,

    input chan_state_t  [NumChannels-1:0] state_i,
    input lock_events_t [NumChannels-1:0] events_i,

    output logic                     events_clear_o,
    output logic         [AddrW-1:0] events_chan_o,
    output lock_events_t             events_mask_o,

    output logic                 time_req_o,
    output logic [    AddrW-1:0] time_chan_o,
    input  logic                 time_valid_i,
    input  logic [LockTimeW-1:0] time_i
);

  // Register offsets
  localparam logic [11:0] OffIrqEn = 12'h000;
  localparam logic [11:0] OffCn0Cfg = 12'h004;
  localparam logic [11:0] OffPldOn = 12'h008;
  localparam logic [11:0] OffPldOff = 12'h00C;
  localparam logic [11:0] OffPldCfg = 12'h010;
  localparam logic [11:0] OffFalseLock = 12'h014;
  localparam logic [11:0] OffSlipThr = 12'h018;
  localparam logic [11:0] OffBitSync = 12'h01C;
  localparam logic [11:0] OffSecSync = 12'h020;
  localparam logic [11:0] OffModeCn0 = 12'h024;
  localparam logic [11:0] OffLostCn0 = 12'h028;
  localparam logic [11:0] OffPullinTime = 12'h02C;
  localparam logic [11:0] OffLockTimeout = 12'h030;
  localparam logic [11:0] OffLostTime = 12'h034;
  localparam logic [11:0] OffSecCn0 = 12'h038;
  localparam logic [11:0] OffStartHold = 12'h03C;
  localparam logic [11:0] OffStartTimeout = 12'h040;
  localparam logic [11:0] OffSettleScale = 12'h044;
  localparam logic [11:0] OffReentryFails = 12'h048;
  localparam logic [11:0] OffPldSigma = 12'h04C;
  localparam logic [11:0] OffPresenceCfg = 12'h050;
  localparam logic [11:0] OffPresenceTime = 12'h054;
  localparam logic [11:0] OffSyncWatch = 12'h060;
  localparam logic [7:0] OffLockCfg = 8'h00;
  localparam logic [7:0] OffLockState = 8'h04;
  localparam logic [7:0] OffLockTime = 8'h08;
  localparam logic [7:0] OffLockEvents = 8'h0C;

  localparam lock_cfg_t CfgReset = '{
      irq_en: '0,
      cn0_shift: 4'd10,
      cn0_settle: 12'd256,
      pld_on: 16'h4CCD,
      pld_off: 16'h3333,
      pld_shift: 4'd6,
      pld_settle: 8'd16,
      false_thr: 16'h1000,
      false_shift: 4'd5,
      slip_thr: 16'h3333,
      bit_count: HistW'(6'd48),
      bit_margin: HistW'(5'd16),
      sec_window: SecCountW'(6'd32),
      sec_mismatch: SecCountW'(8'd200),
      sec_cn0: Cn0W'(1'b0),
      pll_cn0: Cn0W'(9'd320),
      reentry_cn0: Cn0W'(9'd320),
      lost_cn0: Cn0W'(9'd320),
      pullin_ms: MsW'(7'd75),
      timeout_ms: MsW'(9'd500),
      lost_ms: MsW'(10'd1000),
      hold_ms: MsW'(7'd75),
      start_timeout_ms: MsW'(10'd1000),
      pullin_scale: 8'd16,
      hold_scale: 8'd16,
      timeout_scale: 8'd32,
      rehold_scale: 8'd4,
      reentry_fails: 4'd3,
      pld_sigma: 8'h30,
      present_cn0: Cn0W'(9'd352),
      absent_cn0: Cn0W'(9'd304),
      presence_ms: MsW'(7'd100),
      sec_watch: ScoreW'(9'd300),
      bit_watch: HistW'(6'd32)
  };

  function automatic logic [3:0] clamp_shift(logic [3:0] value, logic [3:0] high);
    if (value == '0) return 4'd1;
    if (value > high) return high;
    return value;
  endfunction

  // Decode
  logic is_global, is_channel, chan_ok, access, waiting_q;
  logic [11:0] global_off;
  logic [7:0] chan_off;
  chan_t chan;
  reg_rsp_t rsp_q;
  lock_cfg_t cfg_q;
  logic [NumChannels-1:0][EpochLenW-1:0] epoch_len_q;
  logic [NumChannels-1:0] one_q;

  assign is_global = reg_req_i.addr[RegAddrW-1:12] == RegionLock[RegAddrW-1:12];
  assign is_channel = reg_req_i.addr[RegAddrW-1:14] == RegionLockChannel[RegAddrW-1:14];
  assign chan = reg_req_i.addr[13:8];
  assign chan_ok = 32'(chan) < NumChannels;
  assign global_off = reg_req_i.addr[11:0];
  assign chan_off = reg_req_i.addr[7:0];
  assign access = reg_req_i.valid && !rsp_q.ready && !waiting_q;

  // Reads by channel number see 2^AddrW entries, zero past the last channel
  localparam int unsigned Slots = 2 ** AddrW;

  chan_state_t [Slots-1:0] state_all;
  lock_events_t [Slots-1:0] events_all;
  logic [Slots-1:0][EpochLenW-1:0] epoch_len_all;
  logic [Slots-1:0] one_all;

  for (genvar c = 0; c < Slots; c++) begin : g_slot
    if (c < NumChannels) begin : g_channel
      assign state_all[c] = state_i[c];
      assign events_all[c] = events_i[c];
      assign epoch_len_all[c] = epoch_len_q[c];
      assign one_all[c] = one_q[c];
    end else begin : g_none
      assign state_all[c] = '0;
      assign events_all[c] = '0;
      assign epoch_len_all[c] = '0;
      assign one_all[c] = 1'b0;
    end
  end

  // Read data and errors
  logic [RegDataW-1:0] rdata;
  logic error, time_read;

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    chan_state_t st;
    st = state_all[chan[AddrW-1:0]];
    rdata = '0;
    error = 1'b0;
    time_read = 1'b0;
    if (is_global) begin
      case (global_off)
        OffIrqEn: rdata = RegDataW'(cfg_q.irq_en);
        OffCn0Cfg: rdata = {4'd0, cfg_q.cn0_settle, 12'd0, cfg_q.cn0_shift};
        OffPldOn: rdata = RegDataW'(cfg_q.pld_on);
        OffPldOff: rdata = RegDataW'(cfg_q.pld_off);
        OffPldCfg: rdata = {16'd0, cfg_q.pld_settle, 4'd0, cfg_q.pld_shift};
        OffFalseLock: rdata = {12'd0, cfg_q.false_shift, cfg_q.false_thr};
        OffSlipThr: rdata = RegDataW'(cfg_q.slip_thr);
        OffBitSync: rdata = {16'd0, cfg_q.bit_margin, cfg_q.bit_count};
        OffSecSync: rdata = {6'd0, cfg_q.sec_mismatch, 6'd0, cfg_q.sec_window};
        OffModeCn0: rdata = {6'd0, cfg_q.reentry_cn0, 6'd0, cfg_q.pll_cn0};
        OffLostCn0: rdata = RegDataW'(cfg_q.lost_cn0);
        OffPullinTime: rdata = RegDataW'(cfg_q.pullin_ms);
        OffLockTimeout: rdata = RegDataW'(cfg_q.timeout_ms);
        OffLostTime: rdata = RegDataW'(cfg_q.lost_ms);
        OffSecCn0: rdata = RegDataW'(cfg_q.sec_cn0);
        OffStartHold: rdata = RegDataW'(cfg_q.hold_ms);
        OffStartTimeout: rdata = RegDataW'(cfg_q.start_timeout_ms);
        OffSettleScale: rdata = {cfg_q.rehold_scale, cfg_q.timeout_scale, cfg_q.hold_scale, cfg_q.pullin_scale};
        OffReentryFails: rdata = RegDataW'(cfg_q.reentry_fails);
        OffPldSigma: rdata = RegDataW'(cfg_q.pld_sigma);
        OffPresenceCfg: rdata = {6'd0, cfg_q.absent_cn0, 6'd0, cfg_q.present_cn0};
        OffPresenceTime: rdata = RegDataW'(cfg_q.presence_ms);
        OffSyncWatch: rdata = {8'd0, cfg_q.bit_watch, 4'd0, cfg_q.sec_watch};
        default: error = 1'b1;
      endcase
    end else if (is_channel && chan_ok) begin
      case (chan_off)
        OffLockCfg: rdata = {27'd0, one_all[chan[AddrW-1:0]], 2'd0, epoch_len_all[chan[AddrW-1:0]]};
        OffLockState: begin
          rdata = {
            st.running,
            1'b0,
            st.absent,
            st.bit_phase,
            1'b0,
            st.mode,
            st.sec_sync,
            st.bit_sync,
            st.false_lock,
            st.phase_lock,
            3'd0,
            st.hold,
            st.cn0_valid,
            st.cn0_valid ? st.cn0 : Cn0W'(1'b0)
          };
          error = reg_req_i.write;
        end
        OffLockTime: begin
          error = reg_req_i.write;
          time_read = !reg_req_i.write && st.running;
        end
        OffLockEvents: rdata = RegDataW'(events_all[chan[AddrW-1:0]]);
        default: error = 1'b1;
      endcase
    end else begin
      error = 1'b1;
    end
    if (error || reg_req_i.write) rdata = '0;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Access sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      waiting_q <= 1'b0;
      cfg_q <= CfgReset;
      epoch_len_q <= '0;
      one_q <= '0;
    end else begin
      rsp_q <= '0;
      if (waiting_q) begin
        if (time_valid_i) begin
          waiting_q <= 1'b0;
          rsp_q <= '{ready: 1'b1, error: 1'b0, rdata: RegDataW'(time_i)};
        end
      end else if (access && time_read) begin
        waiting_q <= 1'b1;
      end else if (access) begin
        rsp_q <= '{ready: 1'b1, error: error, rdata: rdata};
        if (reg_req_i.write && !error) begin
          if (is_global) begin
            case (global_off)
              OffIrqEn: cfg_q.irq_en <= {reg_req_i.wdata[8], 2'd0, reg_req_i.wdata[5:0]};
              OffCn0Cfg: begin
                cfg_q.cn0_shift  <= clamp_shift(reg_req_i.wdata[3:0], 4'd10);
                cfg_q.cn0_settle <= reg_req_i.wdata[27:16];
              end
              OffPldOn: cfg_q.pld_on <= reg_req_i.wdata[15:0];
              OffPldOff: cfg_q.pld_off <= reg_req_i.wdata[15:0];
              OffPldCfg: begin
                cfg_q.pld_shift  <= clamp_shift(reg_req_i.wdata[3:0], 4'd8);
                cfg_q.pld_settle <= reg_req_i.wdata[15:8];
              end
              OffFalseLock: begin
                cfg_q.false_thr   <= reg_req_i.wdata[15:0];
                cfg_q.false_shift <= clamp_shift(reg_req_i.wdata[19:16], 4'd8);
              end
              OffSlipThr: cfg_q.slip_thr <= reg_req_i.wdata[15:0];
              OffBitSync: begin
                cfg_q.bit_count  <= reg_req_i.wdata[7:0];
                cfg_q.bit_margin <= reg_req_i.wdata[15:8];
              end
              OffSecSync: begin
                cfg_q.sec_window   <= (reg_req_i.wdata[9:0] == '0) ? SecCountW'(1'b1) : reg_req_i.wdata[9:0];
                cfg_q.sec_mismatch <= reg_req_i.wdata[25:16];
              end
              OffModeCn0: begin
                cfg_q.pll_cn0     <= reg_req_i.wdata[9:0];
                cfg_q.reentry_cn0 <= reg_req_i.wdata[25:16];
              end
              OffLostCn0: cfg_q.lost_cn0 <= reg_req_i.wdata[9:0];
              OffPullinTime: cfg_q.pullin_ms <= reg_req_i.wdata[15:0];
              OffLockTimeout: cfg_q.timeout_ms <= reg_req_i.wdata[15:0];
              OffLostTime: cfg_q.lost_ms <= reg_req_i.wdata[15:0];
              OffSecCn0: cfg_q.sec_cn0 <= reg_req_i.wdata[9:0];
              OffStartHold: cfg_q.hold_ms <= reg_req_i.wdata[15:0];
              OffStartTimeout: cfg_q.start_timeout_ms <= reg_req_i.wdata[15:0];
              OffSettleScale: begin
                cfg_q.pullin_scale  <= reg_req_i.wdata[7:0];
                cfg_q.hold_scale    <= reg_req_i.wdata[15:8];
                cfg_q.timeout_scale <= reg_req_i.wdata[23:16];
                cfg_q.rehold_scale  <= reg_req_i.wdata[31:24];
              end
              OffReentryFails: cfg_q.reentry_fails <= reg_req_i.wdata[3:0];
              OffPldSigma: cfg_q.pld_sigma <= reg_req_i.wdata[7:0];
              OffPresenceCfg: begin
                cfg_q.present_cn0 <= reg_req_i.wdata[9:0];
                cfg_q.absent_cn0  <= reg_req_i.wdata[25:16];
              end
              OffPresenceTime: cfg_q.presence_ms <= reg_req_i.wdata[15:0];
              OffSyncWatch: begin
                cfg_q.sec_watch <= reg_req_i.wdata[ScoreW-1:0];
                cfg_q.bit_watch <= reg_req_i.wdata[16+:HistW];
              end
              default: ;
            endcase
          end else if (chan_off == OffLockCfg) begin
            epoch_len_q[chan[AddrW-1:0]] <= reg_req_i.wdata[EpochLenW-1:0];
            one_q[chan[AddrW-1:0]] <= reg_req_i.wdata[4];
          end
        end
      end
    end
  end

  assign events_clear_o = access && reg_req_i.write && !error && is_channel && chan_off == OffLockEvents;
  assign events_chan_o = chan[AddrW-1:0];
  assign events_mask_o = reg_req_i.wdata[NumEvents-1:0];
  assign time_req_o = access && time_read;
  assign time_chan_o = chan[AddrW-1:0];

  assign reg_rsp_o = rsp_q;
  assign cfg_o = cfg_q;
  assign epoch_len_o = epoch_len_q;
  assign one_o = one_q;

  // Assertions
  `LGN_ASSERT(a_one_response, rsp_q.ready |=> !rsp_q.ready)
  `LGN_ASSERT(a_response_requested, rsp_q.ready |-> reg_req_i.valid)
  `LGN_ASSERT(a_time_answer, time_req_o |-> ##[1:8] time_valid_i)
  `LGN_ASSERT_KNOWN(a_rsp_known, rsp_q)

endmodule
