// Tracking registers: gain staging, per-channel pending gain slots, loop
// configuration, events and the lock status word. A host GAIN_LOAD write or a
// gain-unit result checks its T against the channel's period with two
// bit-serial remainders, then writes the pending slot in a cycle the loop
// engine leaves free. Host loads go first when both arrive together.
`include "lgn_assert.svh"

module lgn_track_regs
  import lgn_pkg::*;
  import lgn_track_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    input logic         start_valid_i,
    input chan_t        start_chan_i,
    input track_start_t start_track_i,

    output track_cfg_t   [NumChannels-1:0] track_cfg_o,
    output logic         [NumChannels-1:0] adaptive_o,
    output track_start_t [NumChannels-1:0] start_row_o,

    input logic [NumChannels-1:0] lock_bit_sync_i,
    input logic [NumChannels-1:0][BitPeriodW-1:0] lock_bit_phase_i,
    input chan_mode_e [NumChannels-1:0] mode_state_i,
    input logic [NumChannels-1:0] sec_clear_i,
    input lock_flags_t [NumChannels-1:0] lock_flags_i,

    input  logic         result_valid_i,
    input  gain_result_t result_i,
    output logic         result_ready_o,

    input  logic                           pend_req_i,
    input  logic         [      AddrW-1:0] pend_chan_i,
    output pending_set_t                   pend_rdata_o,
    output logic         [NumChannels-1:0] pend_valid_o,
    input  logic                           pend_busy_i,

    input logic decision_valid_i,
    input logic [AddrW-1:0] decision_chan_i,
    input logic decision_take_i,
    input drop_e decision_drop_i,

    input logic                     status_valid_i,
    input logic         [AddrW-1:0] status_chan_i,
    input loop_status_t             status_i,

    input gen_t [NumChannels-1:0] gen_i,
    input logic [NumChannels-1:0] running_i,
    input logic [NumChannels-1:0] start_pending_i,

    input  logic       [NumChannels-1:0][BitPeriodW-1:0] wrap_offset_i,
    input  chan_t                                        sync_chan_i,
    output sync_view_t                                   sync_view_o,

    output logic [NumChannels-1:0][LockStatusW-1:0] lock_status_o
);

  localparam int unsigned CountW = 16;
  localparam int unsigned EventW = 5;
  localparam int unsigned RemW = PeriodW;

  typedef enum logic [1:0] {
    StIdle,
    StCheck,
    StLoad
  } state_e;

  // Register offsets
  localparam logic [11:0] OffGainCfg = 12'h000;
  localparam logic [11:0] OffGainFirst = 12'h004;
  localparam logic [11:0] OffGainLast = 12'h01C;
  localparam logic [11:0] OffTakeCount = 12'h020;
  localparam logic [11:0] OffDropCount = 12'h024;
  localparam logic [7:0] OffTrackCfg = 8'h00;
  localparam logic [7:0] OffGainLoad = 8'h04;
  localparam logic [7:0] OffTrackStatus = 8'h08;
  localparam logic [7:0] OffGainEvents = 8'h0C;
  localparam logic [7:0] OffLockStatus = 8'h10;

  // State
  state_e state_q;
  reg_rsp_t rsp_q;
  gain_set_t stage_q;
  logic [CountW-1:0] take_count_q, drop_count_q;
  track_cfg_t [NumChannels-1:0] track_cfg_q;
  track_start_t [NumChannels-1:0] start_row_q;
  logic [NumChannels-1:0] pend_valid_q;
  logic [NumChannels-1:0][EventW-1:0] events_q;
  logic [NumChannels-1:0] limit_q;
  loop_status_t [NumChannels-1:0] status_q;

  // Load in progress
  logic [AddrW-1:0] load_chan_q;
  gen_t load_gen_q;
  logic load_host_q;
  chan_mode_e load_cmode_q;
  gain_set_t load_set_q;
  logic [PeriodW-1:0] dividend_pt_q, dividend_tp_q, divisor_p_q;
  logic [RemW-1:0] rem_pt_q, rem_tp_q;
  logic [3:0] bit_q;
  logic load_we;

  // Reads by channel number see 2^AddrW entries, zero past the last channel
  localparam int unsigned Slots = 2 ** AddrW;

  track_cfg_t [Slots-1:0] track_cfg_all, track_cfg_out_all;
  track_start_t [Slots-1:0] start_row_all;
  loop_status_t [Slots-1:0] status_all;
  logic [Slots-1:0][EventW-1:0] events_all;
  logic [Slots-1:0][LockStatusW-1:0] lock_status_all;
  lock_flags_t [Slots-1:0] lock_flags_all;
  logic [Slots-1:0][BitPeriodW-1:0] wrap_offset_all;
  gen_t [Slots-1:0] gen_all;
  logic [Slots-1:0] pend_valid_all, start_pending_all, running_all;

  for (genvar c = 0; c < Slots; c++) begin : g_slot
    if (c < NumChannels) begin : g_channel
      assign track_cfg_all[c] = track_cfg_q[c];
      assign track_cfg_out_all[c] = track_cfg_o[c];
      assign start_row_all[c] = start_row_q[c];
      assign status_all[c] = status_q[c];
      assign events_all[c] = events_q[c];
      assign lock_status_all[c] = lock_status_o[c];
      assign lock_flags_all[c] = lock_flags_i[c];
      assign wrap_offset_all[c] = wrap_offset_i[c];
      assign gen_all[c] = gen_i[c];
      assign pend_valid_all[c] = pend_valid_q[c];
      assign start_pending_all[c] = start_pending_i[c];
      assign running_all[c] = running_i[c];
    end else begin : g_none
      assign track_cfg_all[c] = '0;
      assign track_cfg_out_all[c] = '0;
      assign start_row_all[c] = '0;
      assign status_all[c] = '0;
      assign events_all[c] = '0;
      assign lock_status_all[c] = '0;
      assign lock_flags_all[c] = '0;
      assign wrap_offset_all[c] = '0;
      assign gen_all[c] = '0;
      assign pend_valid_all[c] = '0;
      assign start_pending_all[c] = '0;
      assign running_all[c] = '0;
    end
  end

  // Decode
  logic is_global, is_channel, chan_ok, access;
  logic [11:0] global_off;
  logic [7:0] chan_off;
  chan_t chan;

  assign is_global = reg_req_i.addr[RegAddrW-1:12] == RegionTrackGlobal[RegAddrW-1:12];
  assign is_channel = reg_req_i.addr[RegAddrW-1:14] == RegionTrackChannel[RegAddrW-1:14];
  assign chan = reg_req_i.addr[13:8];
  assign chan_ok = 32'(chan) < NumChannels;
  assign global_off = reg_req_i.addr[11:0];
  assign chan_off = reg_req_i.addr[7:0];
  assign access = reg_req_i.valid && !rsp_q.ready && (state_q == StIdle);

  function automatic logic [RegDataW-1:0] gain_word(gain_t gain);
    return RegDataW'({gain.expo, gain.mant});
  endfunction

  function automatic gain_t word_gain(logic [GainExpW+GainMantW-1:0] word);
    return '{mant: word[GainMantW-1:0], expo: word[GainExpW+GainMantW-1:GainMantW]};
  endfunction

  function automatic gain_t stage_gain(logic [2:0] index);
    case (index)
      3'd0: return stage_q.gc;
      3'd1: return stage_q.gf;
      3'd2: return stage_q.gr;
      3'd3: return stage_q.hf;
      3'd4: return stage_q.hr;
      3'd5: return stage_q.dp;
      default: return stage_q.di;
    endcase
  endfunction

  // Read data and errors of single-cycle accesses
  logic [RegDataW-1:0] rdata;
  logic error, start_load;

  always_comb begin
    logic [2:0] gain_index;
    rdata = '0;
    error = 1'b0;
    start_load = 1'b0;
    gain_index = global_off[4:2] - 3'd1;
    if (is_global) begin
      if (global_off == OffGainCfg) begin
        rdata = {
          7'd0,
          stage_q.enable,
          6'd0,
          stage_q.fll_states,
          2'd0,
          stage_q.pll_states,
          2'd0,
          stage_q.mode,
          stage_q.t
        };
      end else if (global_off >= OffGainFirst && global_off <= OffGainLast && global_off[1:0] == '0) begin
        rdata = gain_word(stage_gain(gain_index));
      end else if (global_off == OffTakeCount) begin
        rdata = RegDataW'(take_count_q);
      end else if (global_off == OffDropCount) begin
        rdata = RegDataW'(drop_count_q);
      end else begin
        error = 1'b1;
      end
    end else if (is_channel && chan_ok) begin
      case (chan_off)
        OffTrackCfg: begin
          rdata = {
            3'd0,
            track_cfg_all[chan[AddrW-1:0]].bit_phase,
            3'd0,
            track_cfg_all[chan[AddrW-1:0]].bit_period,
            3'd0,
            track_cfg_all[chan[AddrW-1:0]].adaptive,
            3'd0,
            track_cfg_all[chan[AddrW-1:0]].bit_sync,
            2'd0,
            track_cfg_all[chan[AddrW-1:0]].mode,
            3'd0,
            track_cfg_all[chan[AddrW-1:0]].pilot
          };
        end
        OffGainLoad: begin
          start_load = reg_req_i.write && !track_cfg_all[chan[AddrW-1:0]].adaptive;
          error = reg_req_i.write && track_cfg_all[chan[AddrW-1:0]].adaptive;
        end
        OffTrackStatus: begin
          rdata = {
            4'd0,
            start_row_all[chan[AddrW-1:0]].band,
            start_pending_all[chan[AddrW-1:0]],
            running_all[chan[AddrW-1:0]],
            gen_all[chan[AddrW-1:0]],
            3'd0,
            pend_valid_all[chan[AddrW-1:0]],
            3'd0,
            status_all[chan[AddrW-1:0]].enable,
            2'd0,
            status_all[chan[AddrW-1:0]].mode,
            status_all[chan[AddrW-1:0]].t
          };
          error = reg_req_i.write;
        end
        OffGainEvents: rdata = RegDataW'(events_all[chan[AddrW-1:0]]);
        OffLockStatus: begin
          rdata = lock_status_all[chan[AddrW-1:0]];
          error = reg_req_i.write;
        end
        default: error = 1'b1;
      endcase
    end else begin
      error = 1'b1;
    end
    if (error || reg_req_i.write) rdata = '0;
  end

  // Alignment of a set's T with the channel's period
  function automatic logic [PeriodW-1:0] period_of(logic [AddrW-1:0] c);
    logic [SecLenW-1:0] sec_len;
    logic [BitPeriodW-1:0] bit_period;
    sec_len = start_row_all[c].pilot_sec_len;
    bit_period = track_cfg_all[c].bit_period;
    if (track_cfg_all[c].pilot) return (sec_len >= SecLenW'(2'd2)) ? sec_len : PeriodW'(1'b1);
    return (bit_period == '0) ? PeriodW'(1'b1) : PeriodW'(bit_period);
  endfunction

  // Gain-unit results, checked like a host load when their channel takes them
  logic result_chan_ok, result_take, result_drop;
  logic [AddrW-1:0] result_chan;

  assign result_chan = result_i.chan[AddrW-1:0];
  assign result_chan_ok = (32'(result_i.chan) < NumChannels) && track_cfg_all[result_chan].adaptive &&
      running_all[result_chan] && (gen_all[result_chan] == result_i.gen);
  assign result_ready_o = (state_q == StIdle) && !(access && start_load);
  assign result_take = result_valid_i && result_ready_o && result_chan_ok;
  assign result_drop = result_valid_i && result_ready_o && !result_chan_ok;

  function automatic logic [RemW-1:0] rem_step(logic [RemW-1:0] rem, logic next_bit,
                                               logic [PeriodW-1:0] divisor);
    logic [RemW:0] shifted;
    shifted = {rem, next_bit};
    return (shifted >= (RemW + 1)'(divisor)) ? RemW'(shifted - (RemW + 1)'(divisor)) : RemW'(shifted);
  endfunction

  logic [PeriodW-1:0] stage_t_wide;
  logic aligned;

  assign stage_t_wide = PeriodW'(load_set_q.t);
  assign aligned = (load_set_q.t != '0) && ((rem_pt_q == '0) || (rem_tp_q == '0));
  assign load_we = (state_q == StLoad) && !pend_busy_i && !pend_req_i;

  // Access sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      rsp_q <= '0;
      stage_q <= '0;
      take_count_q <= '0;
      drop_count_q <= '0;
      track_cfg_q <= '0;
      load_chan_q <= '0;
      load_gen_q <= '0;
      load_host_q <= 1'b0;
      load_cmode_q <= ChanModeIdle;
      load_set_q <= '0;
      dividend_pt_q <= '0;
      dividend_tp_q <= '0;
      divisor_p_q <= '0;
      rem_pt_q <= '0;
      rem_tp_q <= '0;
      bit_q <= '0;
    end else begin
      rsp_q <= '0;

      // Decisions of the loop engine
      if (decision_valid_i) begin
        if (decision_take_i) take_count_q <= take_count_q + CountW'(take_count_q != '1);
        else drop_count_q <= drop_count_q + CountW'(drop_count_q != '1);
      end

      case (state_q)
        StIdle: begin
          if ((access && start_load) || result_take) begin
            state_q <= StCheck;
            rem_pt_q <= '0;
            rem_tp_q <= '0;
            bit_q <= 4'(PeriodW - 1);
          end
          if (access && start_load) begin
            load_chan_q <= chan[AddrW-1:0];
            load_gen_q <= reg_req_i.wdata[GenW-1:0];
            load_host_q <= 1'b1;
            load_cmode_q <= ChanModeIdle;
            load_set_q <= stage_q;
            dividend_pt_q <= period_of(chan[AddrW-1:0]);
            dividend_tp_q <= PeriodW'(stage_q.t);
            divisor_p_q <= period_of(chan[AddrW-1:0]);
          end else if (result_take) begin
            load_chan_q <= result_chan;
            load_gen_q <= result_i.gen;
            load_host_q <= 1'b0;
            load_cmode_q <= result_i.mode;
            load_set_q <= result_i.set;
            dividend_pt_q <= period_of(result_chan);
            dividend_tp_q <= PeriodW'(result_i.set.t);
            divisor_p_q <= period_of(result_chan);
          end
          if (access && !start_load) begin
            rsp_q <= '{ready: 1'b1, error: error, rdata: rdata};
            if (reg_req_i.write && !error) begin
              if (is_global) begin
                case (global_off)
                  OffGainCfg: begin
                    stage_q.t <= reg_req_i.wdata[7:0];
                    stage_q.mode <= reg_req_i.wdata[9:8];
                    stage_q.pll_states <= reg_req_i.wdata[13:12];
                    stage_q.fll_states <= reg_req_i.wdata[17:16];
                    stage_q.enable <= reg_req_i.wdata[24];
                  end
                  12'h004: stage_q.gc <= word_gain(reg_req_i.wdata[21:0]);
                  12'h008: stage_q.gf <= word_gain(reg_req_i.wdata[21:0]);
                  12'h00C: stage_q.gr <= word_gain(reg_req_i.wdata[21:0]);
                  12'h010: stage_q.hf <= word_gain(reg_req_i.wdata[21:0]);
                  12'h014: stage_q.hr <= word_gain(reg_req_i.wdata[21:0]);
                  12'h018: stage_q.dp <= word_gain(reg_req_i.wdata[21:0]);
                  12'h01C: stage_q.di <= word_gain(reg_req_i.wdata[21:0]);
                  OffTakeCount: take_count_q <= '0;
                  OffDropCount: drop_count_q <= '0;
                  default: ;
                endcase
              end else if (chan_off == OffTrackCfg) begin
                track_cfg_q[chan[AddrW-1:0]] <= '{
                    pilot: reg_req_i.wdata[0],
                    mode: reg_req_i.wdata[5:4],
                    bit_sync: reg_req_i.wdata[8],
                    bit_period: reg_req_i.wdata[20:16],
                    bit_phase: reg_req_i.wdata[28:24],
                    adaptive: reg_req_i.wdata[12],
                    mode_state: ChanModeIdle,
                    sec_len: '0,
                    sec_clear: 1'b0
                };
              end
            end
          end
        end
        StCheck: begin
          rem_pt_q <= rem_step(rem_pt_q, dividend_pt_q[PeriodW-1], stage_t_wide);
          rem_tp_q <= rem_step(rem_tp_q, dividend_tp_q[PeriodW-1], divisor_p_q);
          dividend_pt_q <= dividend_pt_q << 1;
          dividend_tp_q <= dividend_tp_q << 1;
          bit_q <= bit_q - 4'd1;
          if (bit_q == '0) state_q <= StLoad;
        end
        StLoad: begin
          if (load_we) begin
            state_q <= StIdle;
            if (load_host_q) rsp_q <= '{ready: 1'b1, error: 1'b0, rdata: '0};
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Start fields, kept from each start command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_row_q <= '0;
    else if (start_valid_i) start_row_q[start_chan_i[AddrW-1:0]] <= start_track_i;
  end

  // Pending flags, events, limit flags and status mirrors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
      events_q <= '0;
      limit_q <= '0;
      status_q <= '0;
    end else begin
      if (result_drop && 32'(result_i.chan) < NumChannels) events_q[result_chan][4] <= 1'b1;
      if (result_take) limit_q[result_chan] <= result_i.limit;
      if (start_valid_i) limit_q[start_chan_i[AddrW-1:0]] <= 1'b0;
      if (access && reg_req_i.write && is_channel && chan_ok && chan_off == OffGainEvents) begin
        events_q[chan[AddrW-1:0]] <= events_all[chan[AddrW-1:0]] & ~reg_req_i.wdata[EventW-1:0];
      end
      if (decision_valid_i) begin
        pend_valid_q[decision_chan_i] <= 1'b0;
        events_q[decision_chan_i][decision_take_i?0 : 32'(decision_drop_i)] <= 1'b1;
      end
      if (load_we) pend_valid_q[load_chan_q] <= 1'b1;
      if (status_valid_i) status_q[status_chan_i] <= status_i;
    end
  end

  // Pending slots
  pending_set_t load_row;

  assign load_row = '{gen: load_gen_q, aligned: aligned, cmode: load_cmode_q, set: load_set_q};

  lgn_ram_sp #(
      .Depth(NumChannels),
      .Width($bits(pending_set_t))
  ) u_pending (
      .clk_i  (clk_i),
      .req_i  (pend_req_i || load_we),
      .we_i   (load_we),
      .addr_i (load_we ? load_chan_q : pend_chan_i),
      .wdata_i(load_row),
      .rdata_o(pend_rdata_o)
  );

  assign pend_valid_o = pend_valid_q;
  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      track_cfg_o[c] = track_cfg_q[c];
      if (track_cfg_q[c].adaptive) begin
        track_cfg_o[c].bit_sync  = lock_bit_sync_i[c];
        track_cfg_o[c].bit_phase = lock_bit_phase_i[c];
      end
      track_cfg_o[c].mode_state = mode_state_i[c];
      track_cfg_o[c].sec_clear = sec_clear_i[c];
      track_cfg_o[c].sec_len = track_cfg_q[c].pilot ? start_row_q[c].pilot_sec_len
                                                    : start_row_q[c].data_sec_len;
      adaptive_o[c] = track_cfg_q[c].adaptive;
    end
  end

  assign start_row_o = start_row_q;
  assign reg_rsp_o   = rsp_q;

  // Sync view of one channel. The phase is moved from the count c to the count
  // of the epoch field as it stands since the channel's last wrap, so that a
  // captured epoch field gives the bit position without the wrap offset.
  sync_view_t view_d, view_q;

  always_comb begin
    logic [BitPeriodW-1:0] period, phase, offset;
    logic [AddrW-1:0] view_chan;
    view_chan = sync_chan_i[AddrW-1:0];
    phase = track_cfg_out_all[view_chan].bit_phase;
    offset = wrap_offset_all[view_chan];
    period = track_cfg_out_all[view_chan].bit_period;
    if (period == '0) period = BitPeriodW'(1'b1);
    view_d = '{
        tracking: lock_flags_all[view_chan].phase_lock && !lock_flags_all[view_chan].false_lock,
        sec_sync: lock_flags_all[view_chan].sec_sync,
        bit_sync: track_cfg_out_all[view_chan].bit_sync,
        bit_period: period,
        bit_phase: phase - offset + ((phase >= offset) ? '0 : period)
    };
    if (32'(sync_chan_i) >= NumChannels) view_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) view_q <= '0;
    else view_q <= view_d;
  end

  assign sync_view_o = view_q;

  // Lock status words
  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      lock_status_o[c] = {
        lock_flags_i[c].cn0[Cn0W-1:2],
        4'd0,
        limit_q[c],
        lock_flags_i[c].mode,
        status_q[c].t,
        track_cfg_q[c].pilot,
        status_q[c].mode,
        status_q[c].sec_sync,
        track_cfg_o[c].bit_sync,
        lock_flags_i[c].false_lock,
        lock_flags_i[c].phase_lock,
        status_q[c].enable && running_i[c]
      };
    end
  end

  // Assertions
  `LGN_ASSERT(a_start_chan, start_valid_i |-> 32'(start_chan_i) < NumChannels)
  `LGN_ASSERT_NEVER(a_load_clash, load_we && pend_req_i)
  `LGN_ASSERT_NEVER(a_decision_during_load, decision_valid_i && load_we)
  `LGN_ASSERT(a_one_response, rsp_q.ready |=> !rsp_q.ready)
  `LGN_ASSERT(a_response_requested, rsp_q.ready |-> reg_req_i.valid)
  `LGN_ASSERT_KNOWN(a_rsp_known, rsp_q)
  `LGN_ASSERT(a_view_known, !$isunknown(sync_chan_i) |=> !$isunknown(sync_view_o))
  `LGN_ASSERT_KNOWN(a_result_valid_known, result_valid_i)
  `LGN_ASSERT(a_result_known, result_valid_i |-> !$isunknown(result_i))

endmodule
