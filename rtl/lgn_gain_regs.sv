// Gain unit registers: the global block with its coefficient table and
// counters, and the per-channel configuration, status and flags.
`include "lgn_assert.svh"

module lgn_gain_regs
  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import lgn_gain_pkg::*;
  import lgn_gain_table_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels),
    localparam int unsigned NumSlots = 2 ** AddrW
) (
    input logic clk_i,
    input logic rst_ni,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output gain_cfg_t   cfg_o,
    output coef_table_t coef_o,

    output logic [NumSlots-1:0] host_o,
    output logic [NumSlots-1:0] kalman_o,
    output logic [NumSlots-1:0][EpochMsW-1:0] epoch_ms_o,

    output logic cfg_write_o,
    output logic [AddrW-1:0] view_chan_o,
    input chan_view_t view_i,
    output logic flag_clear_o,
    output logic [1:0] flag_clear_bits_o,

    input logic solve_count_i,
    input logic drop_count_i,
    input logic limit_count_i,
    input logic [23:0] busy_cycles_i
);

  localparam int unsigned CountW = 16;

  // Global offsets
  localparam logic [11:0] OffCtrl = 12'h000;
  localparam logic [11:0] OffCn0Step = 12'h004;
  localparam logic [11:0] OffK = 12'h008;
  localparam logic [11:0] OffJerk = 12'h00C;
  localparam logic [11:0] OffFloor = 12'h010;
  localparam logic [11:0] OffHyst = 12'h014;
  localparam logic [11:0] OffTol = 12'h018;
  localparam logic [11:0] OffLimit = 12'h01C;
  localparam logic [11:0] OffPullInBw = 12'h020;
  localparam logic [11:0] OffStartBn = 12'h024;
  localparam logic [11:0] OffDllProp = 12'h028;
  localparam logic [11:0] OffDllInt = 12'h02C;
  localparam logic [11:0] OffHold = 12'h030;
  localparam logic [11:0] OffFllTest = 12'h034;
  localparam logic [11:0] OffAssistTest = 12'h038;
  localparam logic [11:0] OffFallbackMin = 12'h03C;
  localparam logic [11:0] OffBoundFirst = 12'h040;
  localparam logic [11:0] OffBoundLast = 12'h050;
  localparam logic [11:0] OffBusy = 12'h060;
  localparam logic [11:0] OffSolveCount = 12'h064;
  localparam logic [11:0] OffDropCount = 12'h068;
  localparam logic [11:0] OffLimitCount = 12'h06C;
  localparam logic [11:0] OffPullInFirst = 12'h070;
  localparam logic [11:0] OffPullInLast = 12'h088;
  localparam logic [11:0] OffStartCn0 = 12'h08C;
  localparam logic [11:0] OffFallbackHalf = 12'h090;
  localparam logic [11:0] OffEntryQa = 12'h094;
  localparam logic [11:0] OffOscFirst = 12'h098;
  localparam logic [11:0] OffOscLast = 12'h0A4;
  localparam logic [11:0] OffCoefFirst = 12'h100;
  localparam logic [11:0] OffCoefLast = 12'h27C;

  // Channel offsets
  localparam logic [7:0] OffChanCfg = 8'h00;
  localparam logic [7:0] OffChanStatus = 8'h04;
  localparam logic [7:0] OffChanBn = 8'h08;
  localparam logic [7:0] OffChanFlags = 8'h0C;
  localparam logic [7:0] OffChanIter = 8'h10;
  localparam logic [7:0] OffChanQa = 8'h14;
  localparam logic [7:0] OffChanSync = 8'h18;

  // Reset values: k = 1.0, floor = 0.01, tolerance 2^-10, bandwidths 10 and 50 Hz.
  // GAIN_CTRL: enabled, two-state pull-in and fallback FLLs, two-state
  // start-up PLL without an assist at START_BN, and a two-state PIF PLL with a
  // two-state assist below START_CN0 and in re-entry
  localparam logic [31:0] CtrlReset = 32'h8200_2000;
  localparam real_word_t KReset = 24'hF1_8000;
  localparam real_word_t FloorReset = 24'hEA_A3D7;
  localparam real_word_t TolReset = 24'hE8_4000;
  localparam logic [HzW-1:0] PullInReset = 16'h0A00;
  localparam logic [HzW-1:0] StartBnReset = 16'h3200;
  localparam logic [LogW-1:0] HystReset = 16'h0080;
  localparam logic [IterW-1:0] LimitReset = 10'd48;
  localparam logic [Cn0W-1:0] StepReset = 10'd8;
  // Pull-in bins from below 26 dB-Hz to 36 dB-Hz and up: 4, 8 and then 12 Hz
  localparam logic [PullInBins-1:0][HzW-1:0] PullInTableReset = {
    16'h0C00, 16'h0C00, 16'h0C00, 16'h0C00, 16'h0C00, 16'h0800, 16'h0400
  };
  localparam logic [Cn0W-1:0] StartCn0Reset = 10'd560;
  localparam logic [FallbackHalfW-1:0] FallbackHalfReset = 8'd10;
  localparam real_word_t EntryQaReset = '0;
  // Hold test: margin 2.5 degrees and floors of c T at 2.0. FLL test: 0.30 of 1/(12 Th),
  // capped at 15 Hz, least bandwidth 0.5 Hz. Assist test: 0.15 and 2 Hz, forced one-state
  // assist on with its FLL test capped at 5 Hz. Fallback halves from 2 ms while they keep
  // 4 Hz.
  localparam logic [23:0] HoldReset = 24'h20_2028;
  localparam logic [23:0] FllTestReset = 24'h08_F04D;
  localparam logic [31:0] AssistTestReset = 32'h5010_2026;
  localparam logic [15:0] FallbackMinReset = 16'h4002;
  // Oscillator h0 and h-2 of the low (0) and high (1) quality: 1e-21 and 2e-20, 6.4e-20
  // and 4.3e-23
  localparam real_word_t [1:0] OscH0Reset = {24'hB1_971E, 24'hAB_971E};
  localparam real_word_t [1:0] OscHm2Reset = {24'hA6_CFEF, 24'hAF_BCE5};
  localparam logic [NumBounds-1:0][LogW-1:0] BoundReset = {
    16'sd2126, 16'sd1276, 16'sd425, -16'sd425, -16'sd1276
  };

  // State
  reg_rsp_t rsp_q;
  logic enable_q, osc_q;
  logic [1:0] pll_states_q, start_fll_q, fallback_fll_q, adaptive_fll_q, pullin_fll_q, start_pll_q;
  logic start_kalman_q;
  logic [1:0] entry_fll_q;
  logic [PullInBins-1:0][HzW-1:0] pullin_table_q;
  logic [Cn0W-1:0] start_cn0_q;
  logic [FallbackHalfW-1:0] fallback_half_q;
  real_word_t entry_qa_q;
  logic [Cn0W-1:0] cn0_step_q;
  real_word_t k_q, floor_q, tol_q;
  logic [JerkW-1:0] jerk_q;
  logic [LogW-1:0] hyst_q;
  logic [IterW-1:0] limit_q;
  logic [HzW-1:0] pullin_q, start_bn_q;
  gain_t dll_prop_q, dll_int_q;
  logic [NumBounds-1:0][LogW-1:0] bounds_q;
  logic [23:0] hold_q, fll_test_q;
  logic [31:0] assist_test_q;
  logic [15:0] fallback_min_q;
  real_word_t [1:0] osc_h0_q, osc_hm2_q;
  coef_table_t coef_q;
  logic [CountW-1:0] solve_count_q, drop_count_q, limit_count_q;
  logic [NumSlots-1:0] host_q, kalman_q;
  logic [NumSlots-1:0][EpochMsW-1:0] epoch_ms_q;

  // Decode
  logic is_global, is_channel, chan_ok, access;
  logic [11:0] global_off;
  logic [7:0] chan_off;
  chan_t chan;
  logic [AddrW-1:0] chan_index;
  logic [2:0] bound_index;
  logic [2:0] pullin_index;
  logic osc_index, osc_hm2;
  logic [3:0] coef_row;
  logic [2:0] coef_word;

  assign is_global = reg_req_i.addr[RegAddrW-1:12] == RegionGain[RegAddrW-1:12];
  assign is_channel = reg_req_i.addr[RegAddrW-1:14] == RegionGainChannel[RegAddrW-1:14];
  assign chan = reg_req_i.addr[13:8];
  assign chan_ok = 32'(chan) < NumChannels;
  assign chan_index = chan[AddrW-1:0];
  assign global_off = reg_req_i.addr[11:0];
  assign chan_off = reg_req_i.addr[7:0];
  assign access = reg_req_i.valid && !rsp_q.ready;
  assign bound_index = 3'(global_off[4:2]);
  assign pullin_index = 3'((global_off - OffPullInFirst) >> 2);
  assign coef_row = 4'((global_off - OffCoefFirst) >> 5);
  assign coef_word = global_off[4:2];
  assign {osc_index, osc_hm2} = 2'((global_off[3:0] - OffOscFirst[3:0]) >> 2);
  assign view_chan_o = chan_index;

  function automatic logic [RegDataW-1:0] gain_word(gain_t gain);
    return RegDataW'({gain.expo, gain.mant});
  endfunction

  // Slope words keep [15:0] only
  function automatic real_word_t coef_field(logic slope, real_word_t value);
    return slope ? real_word_t'(value[15:0]) : value;
  endfunction

  // Read data and errors
  logic [RegDataW-1:0] rdata;
  logic error, read_only;

  // Table words of the address, as muxes that never index past the tables
  logic [LogW-1:0] bound_word;
  logic [HzW-1:0] pullin_word;
  real_word_t coef_word_value;

  always_comb begin
    bound_word = '0;
    pullin_word = '0;
    coef_word_value = '0;
    for (int unsigned i = 0; i < NumBounds; i++) begin
      if (32'(bound_index) == i) bound_word = bounds_q[i];
    end
    for (int unsigned i = 0; i < PullInBins; i++) begin
      if (32'(pullin_index) == i) pullin_word = pullin_table_q[i];
    end
    for (int unsigned r = 0; r < NumRows; r++) begin
      if (32'(coef_row) == r) coef_word_value = coef_q[r][coef_word];
    end
  end

  always_comb begin
    rdata = '0;
    error = 1'b0;
    read_only = 1'b0;
    if (is_global) begin
      if (global_off == OffCtrl) begin
        rdata = {entry_fll_q, 1'b0, start_kalman_q, 2'd0, start_pll_q, 2'd0, pullin_fll_q, 2'd0,
                 adaptive_fll_q, 2'd0, fallback_fll_q, 2'd0, start_fll_q, 2'd0, pll_states_q, 2'd0,
                 osc_q, enable_q};
      end else if (global_off == OffCn0Step) begin
        rdata = RegDataW'(cn0_step_q);
      end else if (global_off == OffK) begin
        rdata = RegDataW'(k_q);
      end else if (global_off == OffJerk) begin
        rdata = RegDataW'(jerk_q);
      end else if (global_off == OffFloor) begin
        rdata = RegDataW'(floor_q);
      end else if (global_off == OffHyst) begin
        rdata = RegDataW'(hyst_q);
      end else if (global_off == OffTol) begin
        rdata = RegDataW'(tol_q);
      end else if (global_off == OffLimit) begin
        rdata = RegDataW'(limit_q);
      end else if (global_off == OffPullInBw) begin
        rdata = RegDataW'(pullin_q);
      end else if (global_off == OffStartBn) begin
        rdata = RegDataW'(start_bn_q);
      end else if (global_off == OffDllProp) begin
        rdata = gain_word(dll_prop_q);
      end else if (global_off == OffDllInt) begin
        rdata = gain_word(dll_int_q);
      end else if (global_off == OffHold) begin
        rdata = RegDataW'(hold_q);
      end else if (global_off == OffFllTest) begin
        rdata = RegDataW'(fll_test_q);
      end else if (global_off == OffAssistTest) begin
        rdata = assist_test_q;
      end else if (global_off == OffFallbackMin) begin
        rdata = RegDataW'(fallback_min_q);
      end else if (global_off >= OffBoundFirst && global_off <= OffBoundLast &&
                   global_off[1:0] == '0) begin
        rdata = RegDataW'(bound_word);
      end else if (global_off == OffBusy) begin
        rdata = RegDataW'(busy_cycles_i);
        read_only = 1'b1;
      end else if (global_off == OffSolveCount) begin
        rdata = RegDataW'(solve_count_q);
      end else if (global_off == OffDropCount) begin
        rdata = RegDataW'(drop_count_q);
      end else if (global_off == OffLimitCount) begin
        rdata = RegDataW'(limit_count_q);
      end else if (global_off >= OffPullInFirst && global_off <= OffPullInLast &&
                   global_off[1:0] == '0) begin
        rdata = RegDataW'(pullin_word);
      end else if (global_off == OffStartCn0) begin
        rdata = RegDataW'(start_cn0_q);
      end else if (global_off == OffFallbackHalf) begin
        rdata = RegDataW'(fallback_half_q);
      end else if (global_off == OffEntryQa) begin
        rdata = RegDataW'(entry_qa_q);
      end else if (global_off >= OffOscFirst && global_off <= OffOscLast &&
                   global_off[1:0] == '0) begin
        rdata = RegDataW'(osc_hm2 ? osc_hm2_q[osc_index] : osc_h0_q[osc_index]);
      end else if (global_off >= OffCoefFirst && global_off <= OffCoefLast &&
                   global_off[1:0] == '0) begin
        rdata = RegDataW'(coef_field(coef_word[0], coef_word_value));
      end else begin
        error = 1'b1;
      end
    end else if (is_channel && chan_ok) begin
      case (chan_off)
        OffChanCfg: begin
          rdata = RegDataW'({epoch_ms_q[chan_index], 6'd0, kalman_q[chan_index],
                             host_q[chan_index]});
        end
        OffChanStatus: begin
          rdata = {4'd0, view_i.gen, 2'd0, view_i.hold, view_i.active, view_i.jerk_held, 1'b0,
                   view_i.in_flight, view_i.requested, 1'b0, view_i.level, 1'b0, view_i.mode,
                   view_i.t};
          read_only = 1'b1;
        end
        OffChanBn: begin
          rdata = RegDataW'(view_i.bn);
          read_only = 1'b1;
        end
        OffChanFlags: rdata = RegDataW'({view_i.drop_flag, view_i.limit_flag});
        OffChanIter: begin
          rdata = RegDataW'(view_i.iterations);
          read_only = 1'b1;
        end
        OffChanQa: begin
          rdata = RegDataW'(view_i.qa);
          read_only = 1'b1;
        end
        OffChanSync: begin
          rdata = RegDataW'({view_i.synced, 5'd0, view_i.period});
          read_only = 1'b1;
        end
        default: error = 1'b1;
      endcase
    end else begin
      error = 1'b1;
    end
    if (read_only && reg_req_i.write) error = 1'b1;
    if (error || reg_req_i.write) rdata = '0;
  end

  logic write;
  assign write = access && reg_req_i.write && !error;

  // Global registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= CtrlReset[0];
      osc_q <= CtrlReset[1];
      pll_states_q <= CtrlReset[5:4];
      start_fll_q <= CtrlReset[9:8];
      fallback_fll_q <= CtrlReset[13:12];
      adaptive_fll_q <= CtrlReset[17:16];
      pullin_fll_q <= CtrlReset[21:20];
      start_pll_q <= CtrlReset[25:24];
      start_kalman_q <= CtrlReset[28];
      entry_fll_q <= CtrlReset[31:30];
      pullin_table_q <= PullInTableReset;
      start_cn0_q <= StartCn0Reset;
      fallback_half_q <= FallbackHalfReset;
      entry_qa_q <= EntryQaReset;
      cn0_step_q <= StepReset;
      k_q <= KReset;
      jerk_q <= '0;
      floor_q <= FloorReset;
      hyst_q <= HystReset;
      tol_q <= TolReset;
      limit_q <= LimitReset;
      pullin_q <= PullInReset;
      start_bn_q <= StartBnReset;
      dll_prop_q <= '0;
      dll_int_q <= '0;
      hold_q <= HoldReset;
      fll_test_q <= FllTestReset;
      assist_test_q <= AssistTestReset;
      fallback_min_q <= FallbackMinReset;
      osc_h0_q <= OscH0Reset;
      osc_hm2_q <= OscHm2Reset;
      bounds_q <= BoundReset;
      coef_q <= coef_table_t'(CoefReset);
    end else if (write && is_global) begin
      case (global_off)
        OffCtrl: begin
          enable_q <= reg_req_i.wdata[0];
          osc_q <= reg_req_i.wdata[1];
          pll_states_q <= reg_req_i.wdata[5:4];
          start_fll_q <= reg_req_i.wdata[9:8];
          fallback_fll_q <= reg_req_i.wdata[13:12];
          adaptive_fll_q <= reg_req_i.wdata[17:16];
          pullin_fll_q <= reg_req_i.wdata[21:20];
          start_pll_q <= reg_req_i.wdata[25:24];
          start_kalman_q <= reg_req_i.wdata[28];
          entry_fll_q <= reg_req_i.wdata[31:30];
        end
        OffStartCn0: start_cn0_q <= reg_req_i.wdata[Cn0W-1:0];
        OffFallbackHalf: fallback_half_q <= reg_req_i.wdata[FallbackHalfW-1:0];
        OffEntryQa: entry_qa_q <= reg_req_i.wdata[23:0];
        OffCn0Step: cn0_step_q <= reg_req_i.wdata[Cn0W-1:0];
        OffK: k_q <= reg_req_i.wdata[23:0];
        OffJerk: jerk_q <= reg_req_i.wdata[JerkW-1:0];
        OffFloor: floor_q <= reg_req_i.wdata[23:0];
        OffHyst: hyst_q <= reg_req_i.wdata[LogW-1:0];
        OffTol: tol_q <= reg_req_i.wdata[23:0];
        OffLimit: limit_q <= reg_req_i.wdata[IterW-1:0];
        OffPullInBw: pullin_q <= reg_req_i.wdata[HzW-1:0];
        OffStartBn: start_bn_q <= reg_req_i.wdata[HzW-1:0];
        OffDllProp: dll_prop_q <= '{mant: reg_req_i.wdata[15:0], expo: reg_req_i.wdata[21:16]};
        OffDllInt: dll_int_q <= '{mant: reg_req_i.wdata[15:0], expo: reg_req_i.wdata[21:16]};
        OffHold: hold_q <= reg_req_i.wdata[23:0];
        OffFllTest: fll_test_q <= reg_req_i.wdata[23:0];
        OffAssistTest: assist_test_q <= {reg_req_i.wdata[31:24], 2'd0, reg_req_i.wdata[21:20], 3'd0, reg_req_i.wdata[16:0]};
        OffFallbackMin: fallback_min_q <= reg_req_i.wdata[15:0];
        default: begin
          if (global_off >= OffOscFirst && global_off <= OffOscLast) begin
            if (osc_hm2) osc_hm2_q[osc_index] <= reg_req_i.wdata[23:0];
            else osc_h0_q[osc_index] <= reg_req_i.wdata[23:0];
          end
          for (int unsigned i = 0; i < NumBounds; i++) begin
            if (global_off >= OffBoundFirst && global_off <= OffBoundLast &&
                32'(bound_index) == i) begin
              bounds_q[i] <= reg_req_i.wdata[LogW-1:0];
            end
          end
          for (int unsigned i = 0; i < PullInBins; i++) begin
            if (global_off >= OffPullInFirst && global_off <= OffPullInLast &&
                32'(pullin_index) == i) begin
              pullin_table_q[i] <= reg_req_i.wdata[HzW-1:0];
            end
          end
          for (int unsigned r = 0; r < NumRows; r++) begin
            if (global_off >= OffCoefFirst && global_off <= OffCoefLast && 32'(coef_row) == r) begin
              coef_q[r][coef_word] <= coef_field(coef_word[0], reg_req_i.wdata[23:0]);
            end
          end
        end
      endcase
    end
  end

  // Counters
  function automatic logic [CountW-1:0] bump(logic [CountW-1:0] count, logic step);
    return (step && count != '1) ? count + 1'b1 : count;
  endfunction

  logic clear_solve, clear_drop, clear_limit;
  assign clear_solve = write && is_global && global_off == OffSolveCount;
  assign clear_drop = write && is_global && global_off == OffDropCount;
  assign clear_limit = write && is_global && global_off == OffLimitCount;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solve_count_q <= '0;
      drop_count_q <= '0;
      limit_count_q <= '0;
    end else begin
      solve_count_q <= clear_solve ? '0 : bump(solve_count_q, solve_count_i);
      drop_count_q <= clear_drop ? '0 : bump(drop_count_q, drop_count_i);
      limit_count_q <= clear_limit ? '0 : bump(limit_count_q, limit_count_i);
    end
  end

  // Channel configuration
  logic chan_write;
  assign chan_write = write && is_channel && chan_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_q <= '0;
      kalman_q <= '0;
      epoch_ms_q <= '0;
    end else if (chan_write && chan_off == OffChanCfg) begin
      host_q[chan_index] <= reg_req_i.wdata[0];
      kalman_q[chan_index] <= reg_req_i.wdata[1];
      epoch_ms_q[chan_index] <= reg_req_i.wdata[11:8];
    end
  end

  assign cfg_write_o = chan_write && chan_off == OffChanCfg;
  assign flag_clear_o = chan_write && chan_off == OffChanFlags;
  assign flag_clear_bits_o = reg_req_i.wdata[1:0];

  // Response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if (access) begin
      rsp_q <= '{ready: 1'b1, error: error, rdata: rdata};
    end else begin
      rsp_q <= '0;
    end
  end

  assign reg_rsp_o = rsp_q;

  // Outputs, with the documented readings of the zero codes
  always_comb begin
    cfg_o = '0;
    cfg_o.enable = enable_q;
    cfg_o.osc = osc_q;
    cfg_o.pll_states = (pll_states_q == 2'd0) ? 2'd3 : pll_states_q;
    cfg_o.start_fll = (start_fll_q == 2'd3) ? 2'd2 : start_fll_q;
    cfg_o.fallback_fll = (fallback_fll_q == 2'd1) ? 2'd1 : 2'd2;
    cfg_o.adaptive_fll = (adaptive_fll_q == 2'd1) ? 2'd1 : 2'd2;
    cfg_o.pullin_fll = (pullin_fll_q == 2'd1) ? 2'd1 : 2'd2;
    cfg_o.start_pll = (start_pll_q == 2'd0) ? 2'd3 : start_pll_q;
    cfg_o.start_kalman = start_kalman_q;
    cfg_o.entry_fll = (entry_fll_q == 2'd3) ? 2'd2 : entry_fll_q;
    cfg_o.pullin_table = pullin_table_q;
    cfg_o.start_cn0 = start_cn0_q;
    cfg_o.fallback_half = fallback_half_q;
    cfg_o.entry_qa = entry_qa_q;
    cfg_o.cn0_step = cn0_step_q;
    cfg_o.k = k_q;
    cfg_o.jerk = jerk_q;
    cfg_o.floor = floor_q;
    cfg_o.hyst = hyst_q;
    cfg_o.tol = tol_q;
    cfg_o.limit = (limit_q < IterW'(2'd2)) ? IterW'(2'd2) : limit_q;
    cfg_o.pullin_bw = pullin_q;
    cfg_o.start_bn = start_bn_q;
    cfg_o.dll_prop = dll_prop_q;
    cfg_o.dll_int = dll_int_q;
    cfg_o.bounds = bounds_q;
    cfg_o.hold_margin = hold_q[7:0];
    cfg_o.hold_floor2 = hold_q[15:8];
    cfg_o.hold_floor3 = hold_q[23:16];
    cfg_o.fll_fraction = fll_test_q[7:0];
    cfg_o.fll_cap = fll_test_q[15:8];
    cfg_o.fll_min = fll_test_q[23:16];
    cfg_o.assist_fraction = assist_test_q[7:0];
    cfg_o.assist_cap = assist_test_q[15:8];
    cfg_o.force_cap = assist_test_q[31:24];
    cfg_o.fl_assist = assist_test_q[16];
    cfg_o.force_fll = (assist_test_q[21:20] == 2'd1) ? 2'd1 : 2'd2;
    cfg_o.fallback_min = fallback_min_q[7:0];
    cfg_o.fallback_need = fallback_min_q[15:8];
    cfg_o.osc_h0 = osc_h0_q;
    cfg_o.osc_hm2 = osc_hm2_q;
  end

  assign coef_o = coef_q;
  assign host_o = host_q;
  assign kalman_o = kalman_q;
  assign epoch_ms_o = epoch_ms_q;

  `LGN_ASSERT(a_one_response, rsp_q.ready |=> !rsp_q.ready)
  `LGN_ASSERT(a_response_requested, rsp_q.ready |-> $past(reg_req_i.valid))
  `LGN_ASSERT_KNOWN(a_rsp_known, rsp_q)

  for (genvar r = 0; r < NumRows; r++) begin : g_slope_rows
    for (genvar w = 1; w < CoefWords; w += 2) begin : g_slope_words
      `LGN_ASSERT(a_slope_upper_zero, coef_q[r][w][23:16] == '0)
    end
  end

endmodule
