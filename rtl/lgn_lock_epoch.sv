// Epoch pipeline of the lock unit: C/N0 sums, bit-sync histogram and the
// secondary-code search. An observation waits for grid cycle 0, reads the
// previous prompt of its channel, forms the products over three cycles and
// then reads, updates and writes its row of the epoch RAM in cycles 4 to 7,
// so the next observation of the channel always sees the written row. The
// histogram decision and the C/N0 logarithm follow the write.
`include "lgn_assert.svh"

module lgn_lock_epoch
  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import lgn_lock_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels),
    localparam int unsigned RoomW = $clog2(SyncQueueDepth + 1)
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] grid_i,

    input logic       obs_valid_i,
    input epoch_obs_t obs_i,

    input logic             clear_valid_i,
    input logic [AddrW-1:0] clear_chan_i,
    input logic             cmd_valid_i,
    input chan_cmd_t        cmd_i,
    input logic [NumChannels-1:0] both_i,

    input chan_state_t [NumChannels-1:0]                 state_i,
    input logic        [NumChannels-1:0][EpochLenW-1:0] epoch_len_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input lock_cfg_t                                     cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic        [RoomW-1:0] sync_room_i,
    output logic                    sync_push_o,
    output sync_event_t             sync_event_o,

    output logic          result_valid_o,
    output epoch_result_t result_o
);

  localparam int unsigned RemW = BitPeriodW + 1;
  localparam int unsigned Stages = EpochStages;
  localparam int unsigned Slots = 2 ** AddrW;

  function automatic logic [BitPeriodW-1:0] mod_add(logic [BitPeriodW-1:0] a, logic [BitPeriodW-1:0] b,
                                                    logic [BitPeriodW-1:0] period);
    logic [BitPeriodW:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= {1'b0, period}) ? BitPeriodW'(sum - {1'b0, period}) : BitPeriodW'(sum);
  endfunction

  function automatic logic [RemW-1:0] rem_step(logic [RemW-1:0] rem, logic next_bit,
                                               logic [BitPeriodW-1:0] period);
    logic [RemW:0] shifted;
    shifted = {rem, next_bit};
    return (shifted >= (RemW + 1)'(period)) ? RemW'(shifted - (RemW + 1)'(period)) : RemW'(shifted);
  endfunction

  typedef logic [BitPeriodW-1:0] wrap_table_t[2**BitPeriodW];
  typedef logic [Cn0W-1:0] bias_table_t[2**BitPeriodW];

  function automatic wrap_table_t make_wrap_table();
    wrap_table_t table_value;
    for (int unsigned i = 0; i < 2 ** BitPeriodW; i++) table_value[i] = wrap_step(i);
    return table_value;
  endfunction

  function automatic bias_table_t make_bias_table();
    bias_table_t table_value;
    for (int unsigned i = 0; i < 2 ** BitPeriodW; i++) table_value[i] = edge_bias(i);
    return table_value;
  endfunction

  localparam wrap_table_t WrapTable = make_wrap_table();
  localparam bias_table_t BiasTable = make_bias_table();

  // Reads by channel number see 2^AddrW entries, zero past the last channel
  chan_state_t [Slots-1:0] state_all;
  logic [Slots-1:0][EpochLenW-1:0] epoch_len_all;
  logic [Slots-1:0] both_all, fresh_all;
  logic [NumChannels-1:0] fresh_q;

  for (genvar c = 0; c < Slots; c++) begin : g_slot
    if (c < NumChannels) begin : g_channel
      assign state_all[c] = state_i[c];
      assign epoch_len_all[c] = epoch_len_i[c];
      assign both_all[c] = both_i[c];
      assign fresh_all[c] = fresh_q[c];
    end else begin : g_none
      assign state_all[c] = '0;
      assign epoch_len_all[c] = '0;
      assign both_all[c] = 1'b0;
      assign fresh_all[c] = 1'b0;
    end
  end

  // Input hold until grid cycle 0
  logic issue;
  /* verilator lint_off UNUSEDSIGNAL */
  epoch_obs_t hold_q;
  /* verilator lint_on UNUSEDSIGNAL */

  lgn_lock_hold #(
      .Width($bits(epoch_obs_t)),
      .Grid (2'd0)
  ) u_hold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .grid_i (grid_i),
      .valid_i(obs_valid_i),
      .data_i (obs_i),
      .issue_o(issue),
      .data_o (hold_q)
  );

  // Stage valids and items. An item is dropped once its generation is no
  // longer the channel's, and the later stages use only part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Stages-1:0] valid_q;
  lock_item_t item_q[1:Stages-1];
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic current(logic [AddrW-1:0] chan, gen_t gen, chan_state_t [Slots-1:0] state);
    return gen_current(state[chan], gen);
  endfunction

  lock_item_t item0;
  logic valid0;

  always_comb begin
    logic [BitPeriodW-1:0] period;
    period = (hold_q.bit_period == '0) ? BitPeriodW'(1'b1) : hold_q.bit_period;
    item0 = '{
        chan: hold_q.chan,
        gen: hold_q.gen,
        epoch: hold_q.epoch,
        pilot: hold_q.pilot,
        sec_index: hold_q.comp.sec_index,
        sec_chip: hold_q.comp.sec_chip,
        sec_len: hold_q.sec_len,
        period: period,
        aid_on: hold_q.aid_on,
        epoch_len: epoch_len_all[hold_q.chan[AddrW-1:0]]
    };
  end

  assign valid0 = issue && current(item0.chan[AddrW-1:0], item0.gen, state_all);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[Stages-2:0], valid0};
  end

  always_ff @(posedge clk_i) begin
    item_q[1] <= item0;
    for (int unsigned s = 2; s < Stages; s++) item_q[s] <= item_q[s-1];
  end

  // Epoch count modulo Pb, four bits per cycle
  logic [RemW-1:0] rem_q[1:4];

  always_ff @(posedge clk_i) begin
    logic [RemW-1:0] rem;
    rem = '0;
    for (int i = 15; i >= 12; i--) rem = rem_step(rem, item0.epoch[i], item0.period);
    rem_q[1] <= rem;
    for (int s = 1; s < 4; s++) begin
      rem = rem_q[s];
      for (int i = 15 - 4 * s; i >= 12 - 4 * s; i--) rem = rem_step(rem, item_q[s].epoch[i], item_q[s].period);
      rem_q[s+1] <= rem;
    end
  end

  // Stages 1 to 5: terms of the C/N0 meter and the search
  logic prompt_we;
  epoch_terms_t terms6;

  assign prompt_we = valid_q[0] && current(item_q[1].chan[AddrW-1:0], item_q[1].gen, state_all);

  lgn_lock_terms #(
      .NumChannels(NumChannels)
  ) u_terms (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .issue_i     (valid0),
      .valid_i     (valid_q[4:0]),
      .obs_i       (hold_q),
      .write_i     (prompt_we),
      .write_chan_i(item_q[1].chan[AddrW-1:0]),
      .other_on_i  (both_all[item_q[1].chan[AddrW-1:0]]),
      .noise_expo_i(state_all[item_q[4].chan[AddrW-1:0]].noise.expo),
      .terms_o     (terms6)
  );

  logic [BitPeriodW-1:0] emod5_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) emod5_q <= BitPeriodW'(rem_q[4]);
  end

  // Row RAM, read on grid 0 and written on grid 3. It has 2^AddrW rows, so
  // that no channel number reads past it.
  logic row_req, row_we;
  lock_row_t row_rdata, row5, row7_q;
  logic fresh5_q;

  assign row_we  = valid_q[6] && current(item_q[7].chan[AddrW-1:0], item_q[7].gen, state_all);
  assign row_req = valid_q[3] || row_we;

  lgn_ram_sp #(
      .Depth(Slots),
      .Width($bits(lock_row_t))
  ) u_row_ram (
      .clk_i  (clk_i),
      .req_i  (row_req),
      .we_i   (row_we),
      .addr_i (row_we ? item_q[7].chan[AddrW-1:0] : item_q[4].chan[AddrW-1:0]),
      .wdata_i(row7_q),
      .rdata_o(row_rdata)
  );

  // Rows not yet written since a start read as the initial row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fresh_q <= '0;
    else begin
      if (row_we) fresh_q[item_q[7].chan[AddrW-1:0]] <= 1'b0;
      if (clear_valid_i) fresh_q[clear_chan_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) fresh5_q <= fresh_all[item_q[4].chan[AddrW-1:0]];
  end

  assign row5 = fresh5_q ? '0 : row_rdata;

  // Stage 5: row, continuity and the epoch count. The count is registered
  // here because its two modular adds in stage 6 sat in front of the
  // histogram, the bit edge test and the 48-bit sums.
  lock_row_t row6_q;
  logic consec6_q;
  logic [BitPeriodW-1:0] wrap_next5, count5, wrap_next6_q, count6_q;

  always_comb begin
    wrap_next5 = row5.wrap;
    if (row5.seen && (item_q[5].epoch < row5.last_epoch))
      wrap_next5 = mod_add(row5.wrap, WrapTable[item_q[5].period], item_q[5].period);
    count5 = mod_add(emod5_q, wrap_next5, item_q[5].period);
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      row6_q <= row5;
      consec6_q <= row5.seen && (item_q[5].epoch == row5.last_epoch + EpochW'(1'b1));
      wrap_next6_q <= wrap_next5;
      count6_q <= count5;
    end
  end

  // Stage 6: row update and sync decisions
  lock_row_t row6_d;
  chan_state_t state6;
  logic hist_mode6, bias6, room6, settled6;
  cn0_sums_t sums6;
  logic [OverlayW-1:0] hist_overlay6, overlay6;
  sec_row_t sec6;
  logic sec_done6;

  assign state6 = state_all[item_q[6].chan[AddrW-1:0]];
  assign room6 = sync_room_i >= RoomW'(3'd4);
  assign settled6 = row6_q.sec_done && !row6_q.sec.waiting;

  assign hist_mode6 = !item_q[6].pilot && (item_q[6].sec_len < PeriodW'(2'd2)) &&
                      (item_q[6].period >= BitPeriodW'(2'd2)) && (item_q[6].period <= BitPeriodW'(HistBins));
  assign bias6 = !item_q[6].pilot && (item_q[6].sec_len < PeriodW'(2'd2)) &&
                 (item_q[6].period >= BitPeriodW'(2'd2)) && !state6.bit_sync;

  noise_t result_noise;

  lgn_lock_window u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_q),
      .cn0_shift_i (cfg_i.cn0_shift),
      .epoch_len_i (item_q[5].epoch_len),
      .read_sums_i (row5.sums),
      .item_i      (item_q[6]),
      .state_i     (state6),
      .terms_i     (terms6),
      .sums_i      (row6_q.sums),
      .consec_i    (consec6_q),
      .settled_i   (settled6),
      .last_chip_i (row6_q.sec.last_chip),
      .count_i     (count6_q),
      .sums_o      (sums6),
      .write_sums_i(row7_q.sums),
      .noise_o     (result_noise)
  );

  // Bit-sync histogram
  logic [ScoreW-1:0] peak_top, peak_second, lead9;
  logic [BitPeriodW-1:0] peak_index;
  logic bit_declare10, bit_clear10;

  assign lead9 = peak_top - peak_second;

  lgn_lock_hist u_hist (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q),
      .mode_i   (hist_mode6),
      .consec_i (consec6_q),
      .change_i (terms6.change),
      .count_i  (count6_q),
      .overlay_i(row6_q.overlay),
      .overlay_o(hist_overlay6),
      .state_i  (state_all[item_q[9].chan[AddrW-1:0]]),
      .cfg_i    (cfg_i),
      .top_i    (peak_top),
      .lead_i   (lead9),
      .index_i  (peak_index),
      .declare_o(bit_declare10),
      .clear_o  (bit_clear10)
  );

  // Secondary search and watch. The scores are read from the row, not from
  // the histogram's update, which keeps the epoch count away from their adds.
  logic sec_declare7, sec_slip7, sec_clear7, sec_search7, bit_follow7, sec_nowin10, item10_current;
  logic [BitPeriodW-1:0] follow_phase7;

  lgn_lock_sec #(
      .NumChannels(NumChannels)
  ) u_sec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (valid_q),
      .clear_valid_i (clear_valid_i),
      .clear_chan_i  (clear_chan_i),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_i         (cmd_i),
      .state_i       (state_i),
      .cfg_i         (cfg_i),
      .room_i        (room6),
      .read_item_i   (item_q[5]),
      .read_sec_i    (row5.sec),
      .item_i        (item_q[6]),
      .sec_i         (row6_q.sec),
      .done_i        (row6_q.sec_done),
      .consec_i      (consec6_q),
      .count_i       (count6_q),
      .soft_i        (terms6.soft_product),
      .scores_i      (row6_q.overlay),
      .overlay_i     (hist_overlay6),
      .sec_o         (sec6),
      .done_o        (sec_done6),
      .overlay_o     (overlay6),
      .write_i       (row_we),
      .write_item_i  (item_q[7]),
      .declare_o     (sec_declare7),
      .slip_o        (sec_slip7),
      .clear_o       (sec_clear7),
      .search_o      (sec_search7),
      .follow_o      (bit_follow7),
      .follow_phase_o(follow_phase7),
      .decide_i      (item10_current),
      .decide_chan_i (item_q[10].chan[AddrW-1:0]),
      .lead_i        (lead9),
      .index_i       (peak_index),
      .nowin_o       (sec_nowin10)
  );

  always_comb begin
    row6_d = row6_q;
    row6_d.sums = sums6;
    row6_d.last_epoch = item_q[6].epoch;
    row6_d.seen = 1'b1;
    row6_d.wrap = wrap_next6_q;
    row6_d.sec_done = sec_done6;
    row6_d.sec = sec6;
    row6_d.overlay = overlay6;
  end

  // Stage 7: row write and secondary events
  logic bias7_q, sec_push7;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      row7_q <= row6_d;
      bias7_q <= bias6;
    end
  end

  assign sec_push7 = row_we && (sec_declare7 || sec_slip7 || sec_clear7);

  // Stages 8 and 9: largest and second-largest bin or score. Scores enter
  // in offset binary, bins above zero, and offsets past the code at zero.
  logic [SecMax*ScoreW-1:0] peak_bins;

  always_comb begin
    peak_bins = '0;
    for (int unsigned b = 0; b < SecMax; b++) begin
      if (sec_search7) begin
        if (PeriodW'(b) < item_q[7].sec_len)
          peak_bins[b*ScoreW+:ScoreW] = {~row7_q.overlay[b*ScoreW+ScoreW-1], row7_q.overlay[b*ScoreW+:ScoreW-1]};
      end else if (b < HistBins) begin
        peak_bins[b*ScoreW+:ScoreW] = {1'b1, (ScoreW - HistW - 1)'(1'b0), row7_q.overlay[b*HistW+:HistW]};
      end
    end
  end

  lgn_lock_peak #(
      .Bins (SecMax),
      .Width(ScoreW)
  ) u_peak (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_q[6]),
      .bins_i  (peak_bins),
      .top_o   (peak_top),
      .index_o (peak_index),
      .second_o(peak_second)
  );

  // Stage 10: bit sync and its watch, or the phase that a secondary
  // declaration of a data component gives
  logic bit_follow8_q, bit_follow9_q, bit_follow10_q;
  logic [BitPeriodW-1:0] follow_phase8_q, follow_phase9_q, bit_phase10_q;
  logic row_ok8_q, row_ok9_q, row_ok10_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      bit_follow8_q <= bit_follow7;
      follow_phase8_q <= follow_phase7;
      row_ok8_q <= row_we;
    end
    if (valid_q[7]) begin
      bit_follow9_q <= bit_follow8_q;
      follow_phase9_q <= follow_phase8_q;
      row_ok9_q <= row_ok8_q;
    end
    if (valid_q[8]) begin
      bit_follow10_q <= bit_follow9_q;
      row_ok10_q <= row_ok9_q;
      bit_phase10_q <= bit_follow9_q ? follow_phase9_q : peak_index;
    end
  end

  logic bit_push10, bit_clear_push10;

  assign item10_current = valid_q[9] && row_ok10_q && current(item_q[10].chan[AddrW-1:0], item_q[10].gen, state_all);
  assign bit_push10 = item10_current && (bit_follow10_q || (bit_declare10 && sync_room_i >= RoomW'(3'd4)));
  assign bit_clear_push10 = item10_current && !bit_push10 && bit_clear10 && sync_room_i >= RoomW'(3'd4);

  // Sync events: secondary and clears on grid 3, bit on grid 2
  always_comb begin
    sync_push_o = 1'b0;
    sync_event_o = '0;
    if (sec_push7) begin
      sync_push_o = 1'b1;
      sync_event_o = '{
          chan: item_q[7].chan,
          gen: item_q[7].gen,
          kind: sec_declare7 ? SyncSecDeclare : (sec_slip7 ? SyncSecSlip : SyncClear),
          pilot: item_q[7].pilot,
          bit_phase: '0
      };
    end else if (bit_push10 || bit_clear_push10) begin
      sync_push_o = 1'b1;
      sync_event_o = '{
          chan: item_q[10].chan,
          gen: item_q[10].gen,
          kind: bit_push10 ? SyncBit : SyncClear,
          pilot: item_q[10].pilot,
          bit_phase: bit_push10 ? bit_phase10_q : '0
      };
    end
  end

  // C/N0, stages 7 to 13
  logic cn0_valid;
  logic [Cn0W-1:0] cn0;

  lgn_lock_cn0 u_cn0 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_q[6]),
      .signal_i   (row7_q.sums.signal),
      .noise_i    (row7_q.sums.noise),
      .epoch_len_i(item_q[7].epoch_len),
      .bias_i     (bias7_q ? BiasTable[item_q[7].period] : '0),
      .valid_o    (cn0_valid),
      .cn0_o      (cn0)
  );

  // Result, carried from stage 7
  logic [Stages-1:8] settled_q, sec_done_q, clear_q, write_ok_q;
  logic [Stages-1:11] sec_wrap_q;

  always_ff @(posedge clk_i) begin
    settled_q[8] <= (15'(row7_q.sums.count) << item_q[7].epoch_len) >= 15'(cfg_i.cn0_settle);
    sec_done_q[8] <= row7_q.sec_done;
    clear_q[8] <= sec_clear7 && row_we;
    write_ok_q[8] <= row_we;
    for (int unsigned s = 9; s < Stages; s++) begin
      settled_q[s] <= settled_q[s-1];
      sec_done_q[s] <= sec_done_q[s-1];
      clear_q[s] <= (s == 11) ? clear_q[s-1] || bit_clear_push10 : clear_q[s-1];
      write_ok_q[s] <= write_ok_q[s-1];
    end
    sec_wrap_q[11] <= item10_current && sec_nowin10;
    for (int unsigned s = 12; s < Stages; s++) sec_wrap_q[s] <= sec_wrap_q[s-1];
  end

  // Prompt power for the presence test
  logic [PowerW-1:0] power_q[7:Stages-1];

  always_ff @(posedge clk_i) begin
    power_q[7] <= terms6.power;
    for (int unsigned s = 8; s < Stages; s++) power_q[s] <= power_q[s-1];
  end

  logic bit_declared11_q, bit_declared12_q, bit_declared13_q;
  logic [BitPeriodW-1:0] bit_phase11_q, bit_phase12_q, bit_phase13_q;

  always_ff @(posedge clk_i) begin
    bit_declared11_q <= bit_push10;
    bit_phase11_q <= bit_phase10_q;
    bit_declared12_q <= bit_declared11_q;
    bit_phase12_q <= bit_phase11_q;
    bit_declared13_q <= bit_declared12_q;
    bit_phase13_q <= bit_phase12_q;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    lock_item_t it;
    chan_state_t st;
    logic bit_sync;
    it = item_q[13];
    st = state_all[it.chan[AddrW-1:0]];
    bit_sync = st.bit_sync || bit_declared13_q;
    result_valid_o = valid_q[12] && write_ok_q[13];
    result_o = '{
        chan: it.chan,
        gen: it.gen,
        cn0_valid: settled_q[13],
        cn0: cn0,
        pilot: it.pilot,
        synced: it.pilot ? ((it.sec_len < PeriodW'(2'd2)) || sec_done_q[13]) : bit_sync,
        period: it.pilot ? ((it.sec_len < PeriodW'(2'd2)) ? PeriodW'(1'b1) : it.sec_len) : PeriodW'(it.period),
        aid_on: it.aid_on,
        bit_sync: bit_declared13_q,
        bit_phase: bit_phase13_q,
        sec_sync: sec_done_q[13],
        sec_wrap: sec_wrap_q[13],
        noise: result_noise,
        power: power_q[13],
        sync_clear: clear_q[13]
    };
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Assertions
  `LGN_ASSERT(a_issue_grid, valid0 |-> grid_i == 2'd0)
  `LGN_ASSERT(a_row_alone, valid_q[3] |-> !valid_q[4] && !valid_q[5] && !valid_q[6])
  `LGN_ASSERT(a_write_grid, row_we |-> grid_i == 2'd3)
  `LGN_ASSERT(a_cn0_aligned, valid_q[12] == cn0_valid)
  `LGN_ASSERT_NEVER(a_push_clash, sec_push7 && bit_push10)
  `LGN_ASSERT(a_sec_len_index, valid_q[6] && item_q[7].sec_len >= PeriodW'(2'd2)
                               |-> PeriodW'(item_q[7].sec_index) < item_q[7].sec_len)

endmodule
