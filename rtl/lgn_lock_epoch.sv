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

  localparam int unsigned ProdW = 2 * AccW + 4;
  localparam int unsigned RemW = BitPeriodW + 1;
  localparam int unsigned HistVecW = HistBins * HistW;
  localparam int unsigned Stages = 14;
  localparam logic signed [Cn0TermW-1:0] TermMax = {1'b0, {(Cn0TermW - 1) {1'b1}}};
  localparam logic signed [Cn0TermW-1:0] TermMin = signed'({1'b1, {(Cn0TermW - 1) {1'b0}}});
  localparam int unsigned WaitW = 6;

  // Search state, kept in the overlay of the histogram
  typedef struct packed {
    logic [SecCountW-1:0] window;
    logic [SecCountW-1:0] mismatches;
    logic [PeriodW-1:0] slips;
    logic waiting;
    logic [WaitW-1:0] wait_count;
    logic [SecIndexW-1:0] last_index;
    logic last_chip;
  } sec_search_t;

  typedef struct packed {
    logic signed [Cn0SumW-1:0] signal;
    logic signed [Cn0SumW-1:0] noise;
    logic [11:0] count;
    logic [EpochW-1:0] last_epoch;
    logic seen;
    logic [BitPeriodW-1:0] wrap;
    logic sec_done;
    logic [HistVecW-1:0] overlay;
  } epoch_row_t;

  // Item carried down the pipeline
  typedef struct packed {
    chan_t chan;
    gen_t gen;
    logic [EpochW-1:0] epoch;
    logic pilot;
    logic [SecIndexW-1:0] sec_index;
    logic sec_chip;
    logic [PeriodW-1:0] sec_len;
    logic [BitPeriodW-1:0] period;
    logic aid_on;
    logic [EpochLenW-1:0] epoch_len;
  } item_t;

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

  // Round a product to 1/1024 and saturate it to the sum term width
  function automatic logic signed [Cn0TermW-1:0] term(logic signed [ProdW-1:0] value);
    logic signed [ProdW-1:0] scaled;
    scaled = (value + signed'(ProdW'(10'd512))) >>> 10;
    if (scaled > ProdW'(TermMax)) return TermMax;
    if (scaled < $signed(ProdW'(TermMin))) return TermMin;
    return Cn0TermW'(scaled);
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
  item_t item_q[1:Stages-1];
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic current(logic [AddrW-1:0] chan, gen_t gen, chan_state_t [NumChannels-1:0] state);
    return gen_current(state[chan], gen);
  endfunction

  item_t item0;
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
        epoch_len: epoch_len_i[hold_q.chan[AddrW-1:0]]
    };
  end

  assign valid0 = issue && current(item0.chan[AddrW-1:0], item0.gen, state_i);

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

  // Previous prompt of each channel, read on grid 0 and written on grid 1
  logic prompt_req, prompt_we;
  cplx_acc_t prompt_prev;
  cplx_acc_t prompt1_q, half1_q;

  assign prompt_we  = valid_q[0] && current(item_q[1].chan[AddrW-1:0], item_q[1].gen, state_i);
  assign prompt_req = valid0 || prompt_we;

  always_ff @(posedge clk_i) begin
    if (valid0) begin
      prompt1_q <= hold_q.prompt;
      half1_q   <= hold_q.half;
    end
  end

  lgn_ram_sp #(
      .Depth(NumChannels),
      .Width($bits(cplx_acc_t))
  ) u_prompt_ram (
      .clk_i  (clk_i),
      .req_i  (prompt_req),
      .we_i   (prompt_we),
      .addr_i (prompt_we ? item_q[1].chan[AddrW-1:0] : hold_q.chan[AddrW-1:0]),
      .wdata_i(prompt1_q),
      .rdata_o(prompt_prev)
  );

  // Stage 2: operands
  cplx_acc_t prompt2_q, prev2_q, half2_q;
  logic signed [AccW:0] second_i2_q, second_q2_q;
  logic signed [AccW+1:0] split_i2_q, split_q2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      prompt2_q <= prompt1_q;
      prev2_q <= prompt_prev;
      half2_q <= half1_q;
      second_i2_q <= $signed({prompt1_q.i[AccW-1], prompt1_q.i}) - $signed({half1_q.i[AccW-1], half1_q.i});
      second_q2_q <= $signed({prompt1_q.q[AccW-1], prompt1_q.q}) - $signed({half1_q.q[AccW-1], half1_q.q});
      split_i2_q <= $signed({half1_q.i[AccW-1], half1_q.i, 1'b0}) - $signed({{2{prompt1_q.i[AccW-1]}}, prompt1_q.i});
      split_q2_q <= $signed({half1_q.q[AccW-1], half1_q.q, 1'b0}) - $signed({{2{prompt1_q.q[AccW-1]}}, prompt1_q.q});
    end
  end

  // Stage 3: products
  logic signed [ProdW-1:0] dd_i3_q, dd_q3_q, pc_i3_q, pc_q3_q, ph_i3_q, ph_q3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      dd_i3_q <= ProdW'(split_i2_q) * ProdW'(split_i2_q);
      dd_q3_q <= ProdW'(split_q2_q) * ProdW'(split_q2_q);
      pc_i3_q <= ProdW'(prompt2_q.i) * ProdW'(prev2_q.i);
      pc_q3_q <= ProdW'(prompt2_q.q) * ProdW'(prev2_q.q);
      ph_i3_q <= ProdW'(half2_q.i) * ProdW'(second_i2_q);
      ph_q3_q <= ProdW'(half2_q.q) * ProdW'(second_q2_q);
    end
  end

  // Stage 4: sum terms, and the row read on grid 0
  logic signed [Cn0TermW-1:0] noise4_q, half4_q, cons4_q;
  logic change4_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      noise4_q <= term(dd_i3_q + dd_q3_q);
      half4_q <= term((ph_i3_q + ph_q3_q) <<< 2);
      cons4_q <= term(pc_i3_q + pc_q3_q);
      change4_q <= (pc_i3_q + pc_q3_q) < 0;
    end
  end

  logic row_req, row_we;
  epoch_row_t row_rdata, row7_q;
  logic [NumChannels-1:0] fresh_q;
  logic fresh5_q;

  assign row_we  = valid_q[6] && current(item_q[7].chan[AddrW-1:0], item_q[7].gen, state_i);
  assign row_req = valid_q[3] || row_we;

  lgn_ram_sp #(
      .Depth(NumChannels),
      .Width($bits(epoch_row_t))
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
    if (valid_q[3]) fresh5_q <= fresh_q[item_q[4].chan[AddrW-1:0]];
  end

  logic signed [Cn0TermW-1:0] noise5_q, half5_q, cons5_q;
  logic change5_q;
  logic [BitPeriodW-1:0] emod5_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      noise5_q <= noise4_q;
      half5_q <= half4_q;
      cons5_q <= cons4_q;
      change5_q <= change4_q;
      emod5_q <= BitPeriodW'(rem_q[4]);
    end
  end

  // Stage 5: row, shifted sums and continuity
  epoch_row_t row5;
  logic [3:0] leak5;
  logic grow5;
  logic signed [Cn0SumW-1:0] signal_leak6_q, noise_leak6_q;
  logic consec6_q, wrapped6_q, index_next6_q;
  epoch_row_t row6_q;
  logic signed [Cn0TermW-1:0] noise6_q, half6_q, cons6_q;
  logic change6_q;
  logic [BitPeriodW-1:0] emod6_q, wrap_step6_q;

  assign row5 = fresh5_q ? '0 : row_rdata;

  // Plain sums for the first 2^a epochs, leaky after. Leaking from zero
  // would weight the early epochs less and leave about 930 of 1,000 at 1 s.
  always_comb begin
    logic [4:0] shift;
    shift = {1'b0, cfg_i.cn0_shift} - {3'd0, item_q[5].epoch_len};
    leak5 = (shift[4] || shift == '0) ? 4'd1 : shift[3:0];
    grow5 = (row5.count >> leak5) == '0;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      sec_search_t search;
      logic [SecIndexW:0] next_index;
      search = sec_search_t'(row5.overlay[$bits(sec_search_t)-1:0]);
      next_index = {1'b0, search.last_index} + (SecIndexW + 1)'(1'b1);
      if (next_index >= item_q[5].sec_len) next_index = '0;
      row6_q <= row5;
      if (grow5) begin
        signal_leak6_q <= '0;
        noise_leak6_q  <= '0;
      end else begin
        signal_leak6_q <= row5.signal >>> leak5;
        noise_leak6_q  <= row5.noise >>> leak5;
      end
      consec6_q <= row5.seen && (item_q[5].epoch == row5.last_epoch + EpochW'(1'b1));
      wrapped6_q <= row5.seen && (item_q[5].epoch < row5.last_epoch);
      index_next6_q <= (item_q[5].sec_index == SecIndexW'(next_index));
      noise6_q <= noise5_q;
      half6_q <= half5_q;
      cons6_q <= cons5_q;
      change6_q <= change5_q;
      emod6_q <= emod5_q;
      wrap_step6_q <= WrapTable[item_q[5].period];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 6: row update and sync decisions
  epoch_row_t row6_d;
  logic sec_mode6, hist_mode6, room6;
  logic sec_declare6, sec_slip6, sec_wrap6, bit_follow6, bias6;
  logic [BitPeriodW-1:0] count6, follow_phase6;

  assign room6 = sync_room_i >= RoomW'(3'd4);

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    item_t it;
    chan_state_t st;
    sec_search_t search;
    logic [BitPeriodW-1:0] wrap_next;
    logic use_cons, edge_pair, chip_change, pair_ok, skip, search_on;
    logic [SecCountW:0] window_next;
    logic [SecCountW-1:0] mismatches_next;
    logic [HistW-1:0] bin_count[HistBins];
    logic [HistBins-1:0] bin_full, bin_hit;
    logic signed [Cn0TermW-1:0] cons_wiped, signal_term;
    logic [BitPeriodW-1:0] start_count, bin;

    it = item_q[6];
    st = state_i[it.chan[AddrW-1:0]];
    search = sec_search_t'(row6_q.overlay[$bits(sec_search_t)-1:0]);
    row6_d = row6_q;
    pair_ok = 1'b0;
    skip = 1'b0;
    search_on = st.cn0_valid && (st.cn0 >= cfg_i.sec_cn0);
    window_next = '0;
    mismatches_next = '0;
    start_count = '0;
    sec_declare6 = 1'b0;
    sec_slip6 = 1'b0;
    sec_wrap6 = 1'b0;
    bit_follow6 = 1'b0;
    follow_phase6 = '0;

    // Epoch count
    wrap_next = wrapped6_q ? mod_add(row6_q.wrap, wrap_step6_q, it.period) : row6_q.wrap;
    count6 = mod_add(emod6_q, wrap_next, it.period);
    row6_d.wrap = wrap_next;

    // Modes
    sec_mode6 = (it.sec_len >= PeriodW'(2'd2)) && !row6_q.sec_done;
    hist_mode6 = !it.pilot && (it.sec_len < PeriodW'(2'd2)) && (it.period >= BitPeriodW'(2'd2)) &&
                 (it.period <= BitPeriodW'(HistBins)) && !st.bit_sync;
    bias6 = !it.pilot && (it.sec_len < PeriodW'(2'd2)) && (it.period >= BitPeriodW'(2'd2)) && !st.bit_sync;

    // C/N0 sums
    chip_change = it.sec_chip ^ search.last_chip;
    cons_wiped = ((it.sec_len >= PeriodW'(2'd2)) && chip_change) ? -cons6_q : cons6_q;
    edge_pair = !it.pilot && st.bit_sync && (count6 == st.bit_phase);
    use_cons = consec6_q && ((it.sec_len < PeriodW'(2'd2)) || row6_q.sec_done) &&
               (it.pilot || it.period >= BitPeriodW'(2'd2)) && !edge_pair;
    signal_term = use_cons ? cons_wiped : half6_q;
    row6_d.signal = row6_q.signal + Cn0SumW'(signal_term) - signal_leak6_q;
    row6_d.noise = row6_q.noise + Cn0SumW'(noise6_q) - noise_leak6_q;
    row6_d.count = (row6_q.count == '1) ? row6_q.count : row6_q.count + 12'd1;
    row6_d.last_epoch = it.epoch;
    row6_d.seen = 1'b1;

    // Bit-sync histogram. The full flags of every bin come from the row
    // alone, so the late epoch count only selects among them.
    for (int unsigned b = 0; b < HistBins; b++) begin
      bin_count[b] = row6_q.overlay[b*HistW+:HistW];
      bin_full[b] = bin_count[b] == '1;
    end
    bin = (count6 < BitPeriodW'(HistBins)) ? count6 : '0;
    bin_hit = HistBins'(1'b1) << bin;
    if (hist_mode6 && consec6_q && change6_q) begin
      for (int unsigned b = 0; b < HistBins; b++) begin
        bin_count[b] = ((|(bin_full & bin_hit)) ? bin_count[b] >> 1 : bin_count[b]) +
                       HistW'(bin_hit[b]);
      end
    end
    if (hist_mode6) begin
      for (int unsigned b = 0; b < HistBins; b++) row6_d.overlay[b*HistW+:HistW] = bin_count[b];
    end

    // Secondary-code search
    if (sec_mode6) begin
      pair_ok = consec6_q && index_next6_q;
      skip = !it.pilot && (it.sec_index == '0);
      window_next = {1'b0, search.window} + (SecCountW + 1)'(1'b1);
      mismatches_next = search.mismatches + SecCountW'(change6_q != chip_change);
      // The wait count is read only while waiting, and a slip restarts it.
      // Below SEC_CN0 the sign decisions are too noisy, so no pair counts.
      if (!pair_ok || !search_on) begin
        search.window = '0;
        search.mismatches = '0;
        search.waiting = 1'b0;
      end else if (!skip && search.waiting) begin
        search.wait_count = search.wait_count + 1'b1;
        if (search.wait_count == '0) search.waiting = 1'b0;
      end else if (!skip && window_next < (SecCountW + 1)'(cfg_i.sec_window)) begin
        search.window = SecCountW'(window_next);
        search.mismatches = mismatches_next;
      end else if (!skip && room6) begin
        if (mismatches_next <= cfg_i.sec_mismatch) begin
          sec_declare6 = 1'b1;
          row6_d.sec_done = 1'b1;
          if (!it.pilot && (PeriodW'(it.period) == it.sec_len)) begin
            bit_follow6 = 1'b1;
            start_count = BitPeriodW'(it.sec_index);
            follow_phase6 = (count6 >= start_count) ? count6 - start_count : count6 + it.period - start_count;
          end
        end else begin
          sec_slip6 = 1'b1;
          search.waiting = 1'b1;
          search.wait_count = '0;
          if (search.slips + PeriodW'(1'b1) >= it.sec_len) begin
            search.slips = '0;
            sec_wrap6 = 1'b1;
          end else begin
            search.slips = search.slips + PeriodW'(1'b1);
          end
        end
        search.window = '0;
        search.mismatches = '0;
      end
      search.last_index = it.sec_index;
      search.last_chip = it.sec_chip;
      row6_d.overlay[$bits(sec_search_t)-1:0] = search;
    end else if (!hist_mode6) begin
      search.last_index = it.sec_index;
      search.last_chip = it.sec_chip;
      row6_d.overlay[$bits(sec_search_t)-1:0] = search;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 7: row write and secondary events
  logic sec_declare7_q, sec_slip7_q, sec_wrap7_q, bit_follow7_q, hist7_q, bias7_q;
  logic [BitPeriodW-1:0] follow_phase7_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      row7_q <= row6_d;
      sec_declare7_q <= sec_declare6;
      sec_slip7_q <= sec_slip6;
      sec_wrap7_q <= sec_wrap6;
      bit_follow7_q <= bit_follow6;
      follow_phase7_q <= follow_phase6;
      hist7_q <= hist_mode6 && consec6_q && change6_q;
      bias7_q <= bias6;
    end
  end

  logic sec_push7;

  assign sec_push7 = row_we && (sec_declare7_q || sec_slip7_q);

  // Stages 8 and 9: largest and second largest bin
  logic hist8_q, hist9_q, hist10_q;
  logic bit_follow8_q, bit_follow9_q, bit_follow10_q;
  logic [BitPeriodW-1:0] follow_phase8_q, follow_phase9_q, bit_phase10_q;
  logic row_ok8_q, row_ok9_q, row_ok10_q;
  logic [HistW-1:0] peak_top, peak_second;
  logic [BitPeriodW-1:0] peak_index;

  lgn_lock_peak u_peak (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_q[6]),
      .bins_i  (row7_q.overlay),
      .top_o   (peak_top),
      .index_o (peak_index),
      .second_o(peak_second)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      hist8_q <= hist7_q;
      bit_follow8_q <= bit_follow7_q;
      follow_phase8_q <= follow_phase7_q;
      row_ok8_q <= row_we;
    end
    if (valid_q[7]) begin
      hist9_q <= hist8_q;
      bit_follow9_q <= bit_follow8_q;
      follow_phase9_q <= follow_phase8_q;
      row_ok9_q <= row_ok8_q;
    end
  end

  // Stage 10: bit-sync decision and its event

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      hist10_q <= hist9_q && (peak_top >= cfg_i.bit_count) && ((peak_top - peak_second) >= cfg_i.bit_margin);
      bit_follow10_q <= bit_follow9_q;
      row_ok10_q <= row_ok9_q;
      bit_phase10_q <= bit_follow9_q ? follow_phase9_q : peak_index;
    end
  end

  logic bit_push10;

  assign bit_push10 = valid_q[9] && row_ok10_q && current(item_q[10].chan[AddrW-1:0], item_q[10].gen, state_i) &&
                      (bit_follow10_q || (hist10_q && sync_room_i >= RoomW'(3'd4)));

  // Sync events: secondary on grid 3, bit on grid 2
  always_comb begin
    sync_push_o = 1'b0;
    sync_event_o = '0;
    if (sec_push7) begin
      sync_push_o = 1'b1;
      sync_event_o = '{
          chan: item_q[7].chan,
          gen: item_q[7].gen,
          kind: sec_declare7_q ? SyncSecDeclare : SyncSecSlip,
          pilot: item_q[7].pilot,
          bit_phase: '0
      };
    end else if (bit_push10) begin
      sync_push_o = 1'b1;
      sync_event_o = '{
          chan: item_q[10].chan,
          gen: item_q[10].gen,
          kind: SyncBit,
          pilot: item_q[10].pilot,
          bit_phase: bit_phase10_q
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
      .signal_i   (row7_q.signal),
      .noise_i    (row7_q.noise),
      .epoch_len_i(item_q[7].epoch_len),
      .bias_i     (bias7_q ? BiasTable[item_q[7].period] : '0),
      .valid_o    (cn0_valid),
      .cn0_o      (cn0)
  );

  // Result, carried from stage 7
  logic [Stages-1:8] settled_q, sec_done_q, sec_wrap_q, write_ok_q;

  always_ff @(posedge clk_i) begin
    settled_q[8] <= (15'(row7_q.count) << item_q[7].epoch_len) >= 15'(cfg_i.cn0_settle);
    sec_done_q[8] <= row7_q.sec_done;
    sec_wrap_q[8] <= sec_wrap7_q && row_we;
    write_ok_q[8] <= row_we;
    for (int unsigned s = 9; s < Stages; s++) begin
      settled_q[s] <= settled_q[s-1];
      sec_done_q[s] <= sec_done_q[s-1];
      sec_wrap_q[s] <= sec_wrap_q[s-1];
      write_ok_q[s] <= write_ok_q[s-1];
    end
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
    item_t it;
    chan_state_t st;
    logic bit_sync;
    it = item_q[13];
    st = state_i[it.chan[AddrW-1:0]];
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
        noise: '0,
        sync_clear: 1'b0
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
