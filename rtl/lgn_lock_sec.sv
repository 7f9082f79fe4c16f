// Secondary-code search and watch. Every pair of consecutive epochs adds the
// soft product to the score of each code offset whose chips change there,
// and stage 10 declares the best offset or, after sync, reports a better one
// through the channel's request flops. The next epoch of the channel then
// slips the bank to the offset, declares it and waits for the bank to follow.
`include "lgn_assert.svh"

module lgn_lock_sec
  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import lgn_lock_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    input logic [EpochStages-1:0] valid_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic             clear_valid_i,
    input logic [AddrW-1:0] clear_chan_i,
    input logic             cmd_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input chan_cmd_t        cmd_i,

    input chan_state_t [NumChannels-1:0] state_i,
    input lock_cfg_t                     cfg_i,
    input logic                          room_i,

    // Stage 5
    input lock_item_t read_item_i,
    input sec_row_t   read_sec_i,

    // Stage 6
    input  lock_item_t            item_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sec_row_t              sec_i,
    input  logic                  done_i,
    input  logic                  consec_i,
    input  logic [BitPeriodW-1:0] count_i,
    input  logic signed [SoftW-1:0] soft_i,
    input  logic [  OverlayW-1:0] scores_i,
    input  logic [  OverlayW-1:0] overlay_i,
    output sec_row_t              sec_o,
    output logic                  done_o,
    output logic [  OverlayW-1:0] overlay_o,

    // Stage 7
    input  logic                  write_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lock_item_t            write_item_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  declare_o,
    output logic                  slip_o,
    output logic                  clear_o,
    output logic                  search_o,
    output logic                  follow_o,
    output logic [BitPeriodW-1:0] follow_phase_o,

    // Stage 10
    input  logic                  decide_i,
    input  logic [   AddrW-1:0]   decide_chan_i,
    input  logic [  ScoreW-1:0]   lead_i,
    input  logic [BitPeriodW-1:0] index_i,
    output logic                  nowin_o
);

  localparam int unsigned Slots = 2 ** AddrW;

  // Per-channel requests, kept in flops
  logic [NumChannels-1:0] found_q, found_clear_q, reset_served_q;
  logic [NumChannels-1:0][SecIdxW-1:0] found_offset_q;
  logic [NumChannels-1:0][1:0] host_q;

  // Reads by channel number see 2^AddrW entries, zero past the last channel
  chan_state_t [Slots-1:0] state_all;
  logic [Slots-1:0] found_all, found_clear_all, reset_served_all;
  logic [Slots-1:0][SecIdxW-1:0] found_offset_all;
  logic [Slots-1:0][1:0] host_all;

  for (genvar c = 0; c < Slots; c++) begin : g_slot
    if (c < NumChannels) begin : g_channel
      assign state_all[c] = state_i[c];
      assign found_all[c] = found_q[c];
      assign found_clear_all[c] = found_clear_q[c];
      assign reset_served_all[c] = reset_served_q[c];
      assign found_offset_all[c] = found_offset_q[c];
      assign host_all[c] = host_q[c];
    end else begin : g_none
      assign state_all[c] = '0;
      assign found_all[c] = 1'b0;
      assign found_clear_all[c] = 1'b0;
      assign reset_served_all[c] = 1'b0;
      assign found_offset_all[c] = '0;
      assign host_all[c] = '0;
    end
  end

  // Host corrections of a current channel
  logic host_valid;
  logic [AddrW-1:0] host_chan;

  assign host_chan  = cmd_i.chan[AddrW-1:0];
  assign host_valid = cmd_valid_i && (cmd_i.op == CmdSecCorrect) && gen_current(state_all[host_chan], cmd_i.gen);

  // Stage 5: offset o puts this epoch at code index (sec_index + o) mod L.
  // Its pair with the epoch before sees a chip change there, or a data bit
  // edge at index 0, which is left out.
  logic index_next6_q, known6_q;
  logic [SecMax-1:0] flip6_q, count_on6_q;
  logic [SecIdxW-1:0] jump6_q;

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk_i) begin
    if (valid_i[4]) begin
      logic [SecIndexW:0] next_index, index, previous, jump;
      logic [SecIndexW:0] len;
      logic [SecMax-1:0] in_code;
      logic [2**SecIdxW-1:0] code_all;
      len = read_item_i.sec_len;
      code_all = (2 ** SecIdxW)'(read_sec_i.code);
      next_index = {1'b0, read_sec_i.last_index} + (SecIndexW + 1)'(1'b1);
      if (next_index >= len) next_index = '0;
      index_next6_q <= (read_item_i.sec_index == SecIndexW'(next_index));
      jump = {1'b0, read_item_i.sec_index} - next_index;
      if (jump[SecIndexW]) jump = jump + len;
      jump6_q <= SecIdxW'(jump);
      for (int unsigned o = 0; o < SecMax; o++) begin
        in_code[o] = (SecIndexW + 1)'(o) < len;
        index = {1'b0, read_item_i.sec_index} + (SecIndexW + 1)'(o);
        if (index >= len) index = index - len;
        previous = (index == '0) ? len - (SecIndexW + 1)'(1'b1) : index - (SecIndexW + 1)'(1'b1);
        flip6_q[o] <= code_all[SecIdxW'(index)] ^ code_all[SecIdxW'(previous)];
        count_on6_q[o] <= in_code[o] && !(!read_item_i.pilot && index == '0);
      end
      known6_q <= &(read_sec_i.known | ~in_code);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 6: scores, slips, declarations and clears
  logic sec_declare6, sec_slip6, sec_clear6, sec_check6, sec_watch6, bit_follow6;
  logic found_used6, host_used6, reset_used6;
  logic [BitPeriodW-1:0] follow_phase6;

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    chan_state_t st;
    sec_row_t sec;
    logic [AddrW-1:0] chan;
    logic sec_mode, pair_ok, counting, halve, settled;
    logic signed [ScoreW-1:0] score[SecMax];
    logic [BitPeriodW-1:0] start_count;
    logic [SecIdxW:0] moved_next, true_index;

    chan = item_i.chan[AddrW-1:0];
    st = state_all[chan];
    sec = sec_i;
    done_o = done_i;
    overlay_o = overlay_i;
    sec_declare6 = 1'b0;
    sec_slip6 = 1'b0;
    sec_clear6 = 1'b0;
    sec_check6 = 1'b0;
    sec_watch6 = 1'b0;
    bit_follow6 = 1'b0;
    follow_phase6 = sec.follow_phase;
    found_used6 = 1'b0;
    host_used6 = 1'b0;
    reset_used6 = 1'b0;
    halve = 1'b0;
    counting = 1'b0;
    true_index = '0;
    start_count = '0;
    sec_mode = (item_i.sec_len >= PeriodW'(2'd2)) && (item_i.sec_len <= PeriodW'(SecMax));
    settled = done_i && !sec.waiting;

    for (int unsigned o = 0; o < SecMax; o++) score[o] = signed'(scores_i[o*ScoreW+:ScoreW]);
    pair_ok = consec_i && index_next6_q;
    moved_next = {1'b0, sec.moved} + (SecIdxW + 1)'(jump6_q);
    if (moved_next >= (SecIdxW + 1)'(item_i.sec_len)) moved_next = moved_next - (SecIdxW + 1)'(item_i.sec_len);
    if (sec_mode) begin
      if ((sec.declare || sec.waiting) && consec_i) sec.moved = SecIdxW'(moved_next);
      counting = pair_ok && known6_q && st.cn0_valid && (st.cn0 >= cfg_i.sec_cn0) &&
                 (!done_i || settled);
      if (host_all[chan][item_i.pilot] && !done_i) begin
        // A host correction ends the search, and the watch starts once
        // its jump has been seen
        host_used6 = 1'b1;
        done_o = 1'b1;
        sec.waiting = 1'b1;
        sec.host = 1'b1;
        sec.wait_count = '0;
        sec.moved = '0;
        sec.offset = '0;
        sec.slips = '0;
        sec.declare = 1'b0;
        sec.pairs = '0;
        for (int unsigned o = 0; o < SecMax; o++) score[o] = '0;
      end else if (found_all[chan] && !done_i && !sec.declare && sec.slips == '0 && !found_clear_all[chan]) begin
        found_used6 = 1'b1;
        sec.host = 1'b0;
        sec.offset = found_offset_all[chan];
        sec.slips = found_offset_all[chan];
        sec.declare = 1'b1;
        sec.moved = '0;
        true_index = {1'b0, SecIdxW'(item_i.sec_index)} + {1'b0, found_offset_all[chan]};
        if (true_index >= (SecIdxW + 1)'(item_i.sec_len)) true_index = true_index - (SecIdxW + 1)'(item_i.sec_len);
        start_count = BitPeriodW'(true_index);
        sec.follow = !item_i.pilot && (PeriodW'(item_i.period) == item_i.sec_len);
        sec.follow_phase = (count_i >= start_count) ? count_i - start_count : count_i + item_i.period - start_count;
      end else if (found_all[chan] && found_clear_all[chan] && settled && room_i) begin
        found_used6 = 1'b1;
        sec_clear6 = 1'b1;
        done_o = 1'b0;
        sec.pairs = '0;
        for (int unsigned o = 0; o < SecMax; o++) score[o] = '0;
      end else if (sec.slips != '0 && room_i) begin
        sec_slip6 = 1'b1;
        sec.slips = sec.slips - 1'b1;
      end else if (sec.slips == '0 && sec.declare && room_i) begin
        sec_declare6 = 1'b1;
        bit_follow6 = sec.follow;
        sec.declare = 1'b0;
        done_o = 1'b1;
        sec.waiting = 1'b1;
        sec.wait_count = '0;
        sec.pairs = '0;
        for (int unsigned o = 0; o < SecMax; o++) score[o] = '0;
      end else if (counting && !sec.declare && sec.slips == '0) begin
        for (int unsigned o = 0; o < SecMax; o++) begin
          if (count_on6_q[o]) score[o] = score[o] + ((flip6_q[o]) ? ScoreW'(-soft_i) : ScoreW'(soft_i));
          halve = halve || (score[o][ScoreW-1] != score[o][ScoreW-2]);
        end
        if (halve) for (int unsigned o = 0; o < SecMax; o++) score[o] = score[o] >>> 1;
        if (sec.pairs + SecCountW'(1'b1) >= cfg_i.sec_window) begin
          sec.pairs = '0;
          sec_check6 = !done_i;
          sec_watch6 = done_i;
        end else begin
          sec.pairs = sec.pairs + SecCountW'(1'b1);
        end
      end

      // After a declaration or a host correction the dumps follow the new
      // offset once the bank has moved its index by the whole amount
      if (sec.waiting && !host_used6 && !sec_clear6) begin
        sec.wait_count = sec.wait_count + 1'b1;
        if ((pair_ok && !sec.host && !sec_i.declare && sec.moved == sec.offset) ||
            (sec.wait_count == '1 && sec.host)) begin
          sec.waiting = 1'b0;
        end else if (sec.wait_count == '1 && room_i && !sec_declare6 && !sec_slip6) begin
          // The bank never moved by the declared amount
          sec_clear6 = 1'b1;
          sec.waiting = 1'b0;
          done_o = 1'b0;
          sec.pairs = '0;
          for (int unsigned o = 0; o < SecMax; o++) score[o] = '0;
        end
      end

      // Chips are learned by bank index
      sec.code[SecIdxW'(item_i.sec_index)] = item_i.sec_chip;
      sec.known[SecIdxW'(item_i.sec_index)] = 1'b1;
      for (int unsigned o = 0; o < SecMax; o++) overlay_o[o*ScoreW+:ScoreW] = unsigned'(score[o]);
    end

    // A reset request of the mode machine clears every sync of the channel
    if (st.sync_reset && !reset_served_all[chan] && room_i && !sec_declare6 && !sec_slip6 && !sec_clear6) begin
      reset_used6 = 1'b1;
      done_o = 1'b0;
      overlay_o = '0;
      sec.slips = '0;
      sec.declare = 1'b0;
      sec.waiting = 1'b0;
      sec.pairs = '0;
      bit_follow6 = 1'b0;
    end

    sec.last_index = item_i.sec_index;
    sec.last_chip = item_i.sec_chip;
    sec_o = sec;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 7: events leave with the row write
  logic sec_check7_q, sec_watch7_q, found_used7_q, host_used7_q, reset_used7_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[5]) begin
      declare_o <= sec_declare6;
      slip_o <= sec_slip6;
      clear_o <= sec_clear6 || reset_used6;
      sec_check7_q <= sec_check6;
      sec_watch7_q <= sec_watch6;
      found_used7_q <= found_used6;
      host_used7_q <= host_used6;
      reset_used7_q <= reset_used6;
      follow_o <= bit_follow6;
      follow_phase_o <= follow_phase6;
    end
  end

  assign search_o = sec_check7_q || sec_watch7_q;

  // Stages 8 and 9 wait for the peak of the scores
  logic check8_q, check9_q, watch8_q, watch9_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[6]) begin
      check8_q <= sec_check7_q && write_i;
      watch8_q <= sec_watch7_q && write_i;
    end
    if (valid_i[7]) begin
      check9_q <= check8_q;
      watch9_q <= watch8_q;
    end
  end

  // Stage 10: decisions
  logic sec_found10_q, sec_lost10_q;
  logic [BitPeriodW-1:0] sec_offset10_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[8]) begin
      sec_found10_q <= check9_q && (lead_i >= ScoreW'(cfg_i.sec_mismatch));
      nowin_o <= check9_q && (lead_i < ScoreW'(cfg_i.sec_mismatch));
      sec_lost10_q <= watch9_q && (index_i != '0) && (lead_i >= cfg_i.sec_watch);
      sec_offset10_q <= index_i;
    end
  end

  // Per-channel requests
  logic [AddrW-1:0] write_chan;

  assign write_chan = write_item_i.chan[AddrW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q <= '0;
      found_clear_q <= '0;
      found_offset_q <= '0;
      host_q <= '0;
      reset_served_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) if (!state_i[c].sync_reset) reset_served_q[c] <= 1'b0;
      if (write_i) begin
        if (found_used7_q) found_q[write_chan] <= 1'b0;
        if (host_used7_q) host_q[write_chan][write_item_i.pilot] <= 1'b0;
        if (reset_used7_q) begin
          reset_served_q[write_chan] <= 1'b1;
          found_q[write_chan] <= 1'b0;
        end
      end
      if (decide_i && (sec_found10_q || sec_lost10_q)) begin
        found_q[decide_chan_i] <= 1'b1;
        found_clear_q[decide_chan_i] <= sec_lost10_q;
        found_offset_q[decide_chan_i] <= sec_offset10_q;
      end
      if (host_valid) host_q[host_chan][1] <= host_all[host_chan][1] || cmd_i.pilot_corr.valid;
      if (host_valid) host_q[host_chan][0] <= host_all[host_chan][0] || cmd_i.data_corr.valid;
      if (clear_valid_i) begin
        found_q[clear_chan_i] <= 1'b0;
        host_q[clear_chan_i] <= '0;
      end
    end
  end

  // Assertions
  `LGN_ASSERT(a_one_event, valid_i[5] |-> $onehot0({sec_declare6, sec_slip6, sec_clear6, reset_used6}))
  `LGN_ASSERT(a_found_offset, decide_i && sec_found10_q |-> sec_offset10_q < BitPeriodW'(SecMax))

endmodule
