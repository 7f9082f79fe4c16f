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
    /* verilator lint_off UNUSEDSIGNAL */
    input chan_cmd_t        cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int unsigned ProdW = 2 * AccW + 4;
  localparam int unsigned RemW = BitPeriodW + 1;
  localparam int unsigned HistVecW = HistBins * HistW;
  localparam int unsigned ScoreVecW = SecMax * ScoreW;
  localparam int unsigned OverlayW = (HistVecW > ScoreVecW) ? HistVecW : ScoreVecW;
  localparam int unsigned SecIdxW = $clog2(SecMax);
  localparam logic signed [SoftW-1:0] SoftMax = {1'b0, {(SoftW - 1) {1'b1}}};
  localparam int unsigned Stages = 14;
  localparam logic signed [Cn0TermW-1:0] TermMax = {1'b0, {(Cn0TermW - 1) {1'b1}}};
  localparam logic signed [Cn0TermW-1:0] TermMin = signed'({1'b1, {(Cn0TermW - 1) {1'b0}}});
  localparam int unsigned WaitW = 6;
  localparam int unsigned Slots = 2 ** AddrW;
  localparam int unsigned Blocks = 4;
  localparam int unsigned BlockW = 9;

  // Secondary search and watch. The chips are learned by bank index, and the
  // scores of the offsets share the overlay with the bit-sync histogram.
  typedef struct packed {
    logic [SecMax-1:0] code;
    logic [SecMax-1:0] known;
    logic [SecCountW-1:0] pairs;
    logic [SecIdxW-1:0] offset;
    logic [SecIdxW-1:0] slips;
    logic [SecIdxW-1:0] moved;
    logic declare;
    logic follow;
    logic [BitPeriodW-1:0] follow_phase;
    logic waiting;
    logic host;
    logic [WaitW-1:0] wait_count;
    logic [SecIndexW-1:0] last_index;
    logic last_chip;
  } sec_state_t;

  typedef logic signed [Cn0SumW-1:0] sum_t;

  typedef struct packed {
    logic signed [Cn0SumW-1:0] signal;
    logic signed [Cn0SumW-1:0] noise;
    sum_t [Blocks-1:0] signal_block;
    sum_t [Blocks-1:0] noise_block;
    logic [BlockW-1:0] block_count;
    logic [11:0] count;
    logic signed [Cn0SumW-1:0] noise_snap;
    logic [3:0] snap_shift;
    logic [EpochW-1:0] last_epoch;
    logic seen;
    logic [BitPeriodW-1:0] wrap;
    logic sec_done;
    sec_state_t sec;
    logic [OverlayW-1:0] overlay;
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

  // Per-channel requests, kept in flops
  logic [NumChannels-1:0] fresh_q, found_q, found_clear_q, reset_served_q;
  logic [NumChannels-1:0][SecIdxW-1:0] found_offset_q;
  logic [NumChannels-1:0][1:0] host_q;

  // Reads by channel number see 2^AddrW entries, zero past the last channel
  chan_state_t [Slots-1:0] state_all;
  logic [Slots-1:0][EpochLenW-1:0] epoch_len_all;
  logic [Slots-1:0] both_all, fresh_all, found_all, found_clear_all, reset_served_all;
  logic [Slots-1:0][SecIdxW-1:0] found_offset_all;
  logic [Slots-1:0][1:0] host_all;

  for (genvar c = 0; c < Slots; c++) begin : g_slot
    if (c < NumChannels) begin : g_channel
      assign state_all[c] = state_i[c];
      assign epoch_len_all[c] = epoch_len_i[c];
      assign both_all[c] = both_i[c];
      assign fresh_all[c] = fresh_q[c];
      assign found_all[c] = found_q[c];
      assign found_clear_all[c] = found_clear_q[c];
      assign reset_served_all[c] = reset_served_q[c];
      assign found_offset_all[c] = found_offset_q[c];
      assign host_all[c] = host_q[c];
    end else begin : g_none
      assign state_all[c] = '0;
      assign epoch_len_all[c] = '0;
      assign both_all[c] = 1'b0;
      assign fresh_all[c] = 1'b0;
      assign found_all[c] = 1'b0;
      assign found_clear_all[c] = 1'b0;
      assign reset_served_all[c] = 1'b0;
      assign found_offset_all[c] = '0;
      assign host_all[c] = '0;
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
  item_t item_q[1:Stages-1];
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic current(logic [AddrW-1:0] chan, gen_t gen, chan_state_t [Slots-1:0] state);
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

  // Previous prompt of each channel, read on grid 0 and written on grid 1
  logic prompt_req, prompt_we;
  cplx_acc_t prompt_prev;
  cplx_acc_t prompt1_q, half1_q, other1_q, other_half1_q;

  assign prompt_we  = valid_q[0] && current(item_q[1].chan[AddrW-1:0], item_q[1].gen, state_all);
  assign prompt_req = valid0 || prompt_we;

  always_ff @(posedge clk_i) begin
    if (valid0) begin
      prompt1_q <= hold_q.prompt;
      half1_q <= hold_q.half;
      other1_q <= hold_q.other_prompt;
      other_half1_q <= hold_q.other_half;
    end
  end

  // Both RAMs have 2^AddrW rows, so that no channel number reads past them
  lgn_ram_sp #(
      .Depth(Slots),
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
  cplx_acc_t other_half2_q;
  logic signed [AccW:0] other_second_i2_q, other_second_q2_q;
  logic signed [AccW+1:0] other_split_i2_q, other_split_q2_q;
  logic other_on2_q;

  function automatic logic signed [AccW:0] second_half(logic signed [AccW-1:0] prompt, logic signed [AccW-1:0] half);
    return $signed({prompt[AccW-1], prompt}) - $signed({half[AccW-1], half});
  endfunction

  function automatic logic signed [AccW+1:0] half_split(logic signed [AccW-1:0] prompt, logic signed [AccW-1:0] half);
    return $signed({half[AccW-1], half, 1'b0}) - $signed({{2{prompt[AccW-1]}}, prompt});
  endfunction

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      prompt2_q <= prompt1_q;
      prev2_q <= prompt_prev;
      half2_q <= half1_q;
      second_i2_q <= second_half(prompt1_q.i, half1_q.i);
      second_q2_q <= second_half(prompt1_q.q, half1_q.q);
      split_i2_q <= half_split(prompt1_q.i, half1_q.i);
      split_q2_q <= half_split(prompt1_q.q, half1_q.q);
      other_half2_q <= other_half1_q;
      other_second_i2_q <= second_half(other1_q.i, other_half1_q.i);
      other_second_q2_q <= second_half(other1_q.q, other_half1_q.q);
      other_split_i2_q <= half_split(other1_q.i, other_half1_q.i);
      other_split_q2_q <= half_split(other1_q.q, other_half1_q.q);
      other_on2_q <= both_all[item_q[1].chan[AddrW-1:0]];
    end
  end

  // Stage 3: products
  logic signed [ProdW-1:0] dd_i3_q, dd_q3_q, pc_i3_q, pc_q3_q, ph_i3_q, ph_q3_q;
  logic signed [ProdW-1:0] od_i3_q, od_q3_q, oh_i3_q, oh_q3_q, ii3_q;
  logic other_on3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      dd_i3_q <= ProdW'(split_i2_q) * ProdW'(split_i2_q);
      dd_q3_q <= ProdW'(split_q2_q) * ProdW'(split_q2_q);
      pc_i3_q <= ProdW'(prompt2_q.i) * ProdW'(prev2_q.i);
      pc_q3_q <= ProdW'(prompt2_q.q) * ProdW'(prev2_q.q);
      ph_i3_q <= ProdW'(half2_q.i) * ProdW'(second_i2_q);
      ph_q3_q <= ProdW'(half2_q.q) * ProdW'(second_q2_q);
      ii3_q <= ProdW'(prompt2_q.i) * ProdW'(prompt2_q.i);
      od_i3_q <= ProdW'(other_split_i2_q) * ProdW'(other_split_i2_q);
      od_q3_q <= ProdW'(other_split_q2_q) * ProdW'(other_split_q2_q);
      oh_i3_q <= ProdW'(other_half2_q.i) * ProdW'(other_second_i2_q);
      oh_q3_q <= ProdW'(other_half2_q.q) * ProdW'(other_second_q2_q);
      other_on3_q <= other_on2_q;
    end
  end

  // Stage 4: sum terms, and the row read on grid 0
  logic signed [Cn0TermW-1:0] noise4_q, half4_q, cons4_q, other_noise4_q, other_half4_q, inphase4_q;
  logic change4_q, other_on4_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      noise4_q <= term(dd_i3_q + dd_q3_q);
      half4_q <= term((ph_i3_q + ph_q3_q) <<< 2);
      cons4_q <= term(pc_i3_q + pc_q3_q);
      change4_q <= (pc_i3_q + pc_q3_q) < 0;
      inphase4_q <= term(((ii3_q <<< 1) - dd_i3_q - dd_q3_q) >>> 1);
      other_noise4_q <= term(od_i3_q + od_q3_q);
      other_half4_q <= term((oh_i3_q + oh_q3_q) <<< 2);
      other_on4_q <= other_on3_q;
    end
  end

  logic row_req, row_we;
  epoch_row_t row_rdata, row7_q;
  logic fresh5_q;

  assign row_we  = valid_q[6] && current(item_q[7].chan[AddrW-1:0], item_q[7].gen, state_all);
  assign row_req = valid_q[3] || row_we;

  lgn_ram_sp #(
      .Depth(Slots),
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
    if (valid_q[3]) fresh5_q <= fresh_all[item_q[4].chan[AddrW-1:0]];
  end

  logic signed [Cn0TermW-1:0] noise5_q, half5_q, cons5_q, cons_neg5_q, inphase5_q;
  logic change5_q;
  logic [BitPeriodW-1:0] emod5_q;
  logic signed [SoftW-1:0] soft5_q;

  // The soft product in steps of about a quarter of the noise power
  // (E|n|^2 = 2^(expo + 15 .. 16) LSB^2, terms in 1/1024 LSB^2)
  function automatic logic signed [SoftW-1:0] soft_product(logic signed [Cn0TermW-1:0] value, logic [NoiseExpW-1:0] expo);
    logic signed [Cn0TermW-1:0] scaled;
    scaled = value >>> ({1'b0, expo} + 7'd3);
    if (scaled > Cn0TermW'(SoftMax)) return SoftMax;
    if (scaled < -Cn0TermW'(SoftMax)) return -SoftMax;
    return SoftW'(scaled);
  endfunction

  function automatic logic signed [Cn0TermW-1:0] mean2(logic signed [Cn0TermW-1:0] a, logic signed [Cn0TermW-1:0] b);
    logic signed [Cn0TermW:0] sum;
    sum = (Cn0TermW + 1)'(a) + (Cn0TermW + 1)'(b);
    return Cn0TermW'(sum >>> 1);
  endfunction

  // Both components of a two-component channel carry the same power, so
  // their terms are averaged and each term stays that of one prompt
  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      noise5_q <= other_on4_q ? mean2(noise4_q, other_noise4_q) : noise4_q;
      half5_q <= other_on4_q ? mean2(half4_q, other_half4_q) : half4_q;
      inphase5_q <= other_on4_q ? mean2(inphase4_q, other_half4_q) : inphase4_q;
      cons5_q <= other_on4_q ? mean2(cons4_q, other_half4_q) : cons4_q;
      cons_neg5_q <= other_on4_q ? mean2(-cons4_q, other_half4_q) : -cons4_q;
      change5_q <= change4_q;
      emod5_q <= BitPeriodW'(rem_q[4]);
      soft5_q <= soft_product(cons4_q, state_all[item_q[4].chan[AddrW-1:0]].noise.expo);
    end
  end

  // Stage 5: row, shifted sums, continuity and the offsets' chip changes
  epoch_row_t row5;
  logic [3:0] leak5, block5;
  logic signed [Cn0SumW-1:0] signal_drop6_q, noise_drop6_q;
  logic block_end6_q;
  logic consec6_q, wrapped6_q, index_next6_q;
  epoch_row_t row6_q;
  logic signed [Cn0TermW-1:0] noise6_q, half6_q, cons6_q, cons_neg6_q, inphase6_q;
  logic first6_q;
  logic [3:0] block6_q;
  logic change6_q;
  logic [BitPeriodW-1:0] emod6_q, wrap_step6_q;
  logic signed [SoftW-1:0] soft6_q;
  logic [SecMax-1:0] flip6_q, count_on6_q;
  logic [SecIdxW-1:0] jump6_q;
  logic known6_q;

  assign row5 = fresh5_q ? '0 : row_rdata;

  // The sums cover the last three to four blocks of 2^(a - 2) epochs, so a
  // step of C/N0 has left them 2^a epochs later, and every epoch in them
  // has the same weight
  always_comb begin
    logic [4:0] shift;
    shift = {1'b0, cfg_i.cn0_shift} - {3'd0, item_q[5].epoch_len};
    leak5 = (shift[4] || shift == '0) ? 4'd1 : shift[3:0];
    block5 = (leak5 > 4'd2) ? leak5 - 4'd2 : 4'd0;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      logic [SecIndexW:0] next_index, index, previous, jump;
      logic [SecIndexW:0] len;
      logic [SecMax-1:0] in_code;
      logic [2**SecIdxW-1:0] code_all;
      len = item_q[5].sec_len;
      code_all = (2 ** SecIdxW)'(row5.sec.code);
      next_index = {1'b0, row5.sec.last_index} + (SecIndexW + 1)'(1'b1);
      if (next_index >= len) next_index = '0;
      row6_q <= row5;
      block_end6_q <= (row5.block_count + BlockW'(1'b1)) == (BlockW'(1'b1) << block5);
      if ((row5.block_count + BlockW'(1'b1)) == (BlockW'(1'b1) << block5)) begin
        signal_drop6_q <= row5.signal_block[Blocks-1];
        noise_drop6_q  <= row5.noise_block[Blocks-1];
      end else begin
        signal_drop6_q <= '0;
        noise_drop6_q  <= '0;
      end
      first6_q <= (row5.count >> block5) == '0;
      consec6_q <= row5.seen && (item_q[5].epoch == row5.last_epoch + EpochW'(1'b1));
      wrapped6_q <= row5.seen && (item_q[5].epoch < row5.last_epoch);
      index_next6_q <= (item_q[5].sec_index == SecIndexW'(next_index));
      jump = {1'b0, item_q[5].sec_index} - next_index;
      if (jump[SecIndexW]) jump = jump + len;
      jump6_q <= SecIdxW'(jump);
      noise6_q <= noise5_q;
      half6_q <= half5_q;
      cons6_q <= cons5_q;
      cons_neg6_q <= cons_neg5_q;
      inphase6_q <= inphase5_q;
      block6_q <= block5;
      change6_q <= change5_q;
      emod6_q <= emod5_q;
      wrap_step6_q <= WrapTable[item_q[5].period];
      soft6_q <= soft5_q;

      // Offset o puts this epoch at code index (sec_index + o) mod L. Its
      // pair with the epoch before sees a chip change there, or a data bit
      // edge at index 0, which is left out.
      for (int unsigned o = 0; o < SecMax; o++) begin
        in_code[o] = (SecIndexW + 1)'(o) < len;
        index = {1'b0, item_q[5].sec_index} + (SecIndexW + 1)'(o);
        if (index >= len) index = index - len;
        previous = (index == '0) ? len - (SecIndexW + 1)'(1'b1) : index - (SecIndexW + 1)'(1'b1);
        flip6_q[o] <= code_all[SecIdxW'(index)] ^ code_all[SecIdxW'(previous)];
        count_on6_q[o] <= in_code[o] && !(!item_q[5].pilot && index == '0);
      end
      known6_q <= &(row5.sec.known | ~in_code);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  logic host_valid;
  logic [AddrW-1:0] host_chan;

  assign host_chan  = cmd_i.chan[AddrW-1:0];
  assign host_valid = cmd_valid_i && (cmd_i.op == CmdSecCorrect) && current(host_chan, cmd_i.gen, state_all);


  // Stage 6: row update and sync decisions
  epoch_row_t row6_d;
  logic sec_mode6, hist_mode6, room6;
  logic sec_declare6, sec_slip6, sec_clear6, sec_check6, sec_watch6, bit_follow6, bias6;
  logic found_used6, host_used6, reset_used6;
  logic [BitPeriodW-1:0] count6, follow_phase6;

  assign room6 = sync_room_i >= RoomW'(3'd4);

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    item_t it;
    chan_state_t st;
    sec_state_t sec;
    logic [AddrW-1:0] chan;
    logic [BitPeriodW-1:0] wrap_next;
    logic use_cons, edge_pair, chip_change, pair_ok, counting, halve, settled;
    logic [HistW-1:0] bin_count[HistBins];
    logic [HistBins-1:0] bin_full, bin_hit;
    logic signed [ScoreW-1:0] score[SecMax];
    logic signed [Cn0TermW-1:0] cons_wiped, signal_term;
    logic [3:0] count_log;
    logic [BitPeriodW-1:0] bin, start_count;
    logic [SecIdxW:0] moved_next, true_index;

    it = item_q[6];
    chan = it.chan[AddrW-1:0];
    st = state_all[chan];
    sec = row6_q.sec;
    row6_d = row6_q;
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

    // Epoch count
    wrap_next = wrapped6_q ? mod_add(row6_q.wrap, wrap_step6_q, it.period) : row6_q.wrap;
    count6 = mod_add(emod6_q, wrap_next, it.period);
    row6_d.wrap = wrap_next;

    // Modes
    sec_mode6 = (it.sec_len >= PeriodW'(2'd2)) && (it.sec_len <= PeriodW'(SecMax));
    hist_mode6 = !it.pilot && (it.sec_len < PeriodW'(2'd2)) && (it.period >= BitPeriodW'(2'd2)) &&
                 (it.period <= BitPeriodW'(HistBins));
    bias6 = !it.pilot && (it.sec_len < PeriodW'(2'd2)) && (it.period >= BitPeriodW'(2'd2)) && !st.bit_sync;
    settled = row6_q.sec_done && !sec.waiting;

    // C/N0 sums
    chip_change = it.sec_chip ^ sec.last_chip;
    cons_wiped = ((it.sec_len >= PeriodW'(2'd2)) && chip_change) ? cons_neg6_q : cons6_q;
    edge_pair = !it.pilot && st.bit_sync && (count6 == st.bit_phase);
    use_cons = consec6_q && ((it.sec_len < PeriodW'(2'd2)) || settled) &&
               (it.pilot || it.period >= BitPeriodW'(2'd2)) && !edge_pair;
    if (use_cons) signal_term = cons_wiped;
    else if (st.phase_lock) signal_term = inphase6_q;
    else signal_term = half6_q;
    row6_d.signal = row6_q.signal + Cn0SumW'(signal_term) - signal_drop6_q;
    row6_d.noise = row6_q.noise + Cn0SumW'(noise6_q) - noise_drop6_q;
    row6_d.signal_block[0] = row6_q.signal_block[0] + Cn0SumW'(signal_term);
    row6_d.noise_block[0] = row6_q.noise_block[0] + Cn0SumW'(noise6_q);
    row6_d.block_count = row6_q.block_count + BlockW'(1'b1);
    if (block_end6_q) begin
      for (int unsigned b = Blocks - 1; b > 0; b--) begin
        row6_d.signal_block[b] = row6_d.signal_block[b-1];
        row6_d.noise_block[b] = row6_d.noise_block[b-1];
      end
      row6_d.signal_block[0] = '0;
      row6_d.noise_block[0] = '0;
      row6_d.block_count = '0;
    end
    row6_d.count = (row6_q.count == '1) ? row6_q.count : row6_q.count + 12'd1;
    row6_d.last_epoch = it.epoch;
    row6_d.seen = 1'b1;

    // Noise snapshot at whole powers of two of the sum's weight
    count_log = '0;
    for (int unsigned b = 0; b < 12; b++) if (row6_d.count[b]) count_log = 4'(b);
    if (!first6_q && block_end6_q) begin
      row6_d.noise_snap = row6_d.noise_block[1];
      row6_d.snap_shift = block6_q;
    end else if (first6_q && (row6_d.count & (row6_d.count - 12'd1)) == '0) begin
      row6_d.noise_snap = row6_d.noise;
      row6_d.snap_shift = count_log;
    end

    // Bit-sync histogram, kept after bit sync for the watch. The full flags
    // of every bin come from the row alone, so the late epoch count only
    // selects among them.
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
      row6_d.overlay = '0;
      for (int unsigned b = 0; b < HistBins; b++) row6_d.overlay[b*HistW+:HistW] = bin_count[b];
    end

    // Secondary search and watch
    for (int unsigned o = 0; o < SecMax; o++) score[o] = signed'(row6_q.overlay[o*ScoreW+:ScoreW]);
    pair_ok = consec6_q && index_next6_q;
    moved_next = {1'b0, sec.moved} + (SecIdxW + 1)'(jump6_q);
    if (moved_next >= (SecIdxW + 1)'(it.sec_len)) moved_next = moved_next - (SecIdxW + 1)'(it.sec_len);
    if (sec_mode6) begin
      if ((sec.declare || sec.waiting) && consec6_q) sec.moved = SecIdxW'(moved_next);
      counting = pair_ok && known6_q && st.cn0_valid && (st.cn0 >= cfg_i.sec_cn0) &&
                 (!row6_q.sec_done || settled);
      if (host_all[chan][it.pilot] && !row6_q.sec_done) begin
        // A host correction ends the search, and the watch starts once
        // its jump has been seen
        host_used6 = 1'b1;
        row6_d.sec_done = 1'b1;
        sec.waiting = 1'b1;
        sec.host = 1'b1;
        sec.wait_count = '0;
        sec.moved = '0;
        sec.offset = '0;
        sec.slips = '0;
        sec.declare = 1'b0;
        sec.pairs = '0;
        for (int unsigned o = 0; o < SecMax; o++) score[o] = '0;
      end else if (found_all[chan] && !row6_q.sec_done && !found_clear_all[chan] && !st.adaptive &&
                   found_offset_all[chan] != '0) begin
        // Tracking drops the sync events of a channel in host operation,
        // so only an offset of 0 can be declared there
        found_used6 = 1'b1;
      end else if (found_all[chan] && !row6_q.sec_done && !sec.declare && sec.slips == '0 && !found_clear_all[chan]) begin
        found_used6 = 1'b1;
        sec.host = 1'b0;
        sec.offset = found_offset_all[chan];
        sec.slips = found_offset_all[chan];
        sec.declare = 1'b1;
        sec.moved = '0;
        true_index = {1'b0, SecIdxW'(it.sec_index)} + {1'b0, found_offset_all[chan]};
        if (true_index >= (SecIdxW + 1)'(it.sec_len)) true_index = true_index - (SecIdxW + 1)'(it.sec_len);
        start_count = BitPeriodW'(true_index);
        sec.follow = !it.pilot && (PeriodW'(it.period) == it.sec_len);
        sec.follow_phase = (count6 >= start_count) ? count6 - start_count : count6 + it.period - start_count;
      end else if (found_all[chan] && found_clear_all[chan] && settled && room6) begin
        found_used6 = 1'b1;
        sec_clear6 = 1'b1;
        row6_d.sec_done = 1'b0;
        sec.pairs = '0;
        for (int unsigned o = 0; o < SecMax; o++) score[o] = '0;
      end else if (sec.slips != '0 && room6) begin
        sec_slip6 = 1'b1;
        sec.slips = sec.slips - 1'b1;
      end else if (sec.slips == '0 && sec.declare && room6) begin
        sec_declare6 = 1'b1;
        bit_follow6 = sec.follow;
        sec.declare = 1'b0;
        row6_d.sec_done = 1'b1;
        sec.waiting = 1'b1;
        sec.wait_count = '0;
        sec.pairs = '0;
        for (int unsigned o = 0; o < SecMax; o++) score[o] = '0;
      end else if (counting && !sec.declare && sec.slips == '0) begin
        for (int unsigned o = 0; o < SecMax; o++) begin
          if (count_on6_q[o]) score[o] = score[o] + ((flip6_q[o]) ? ScoreW'(-soft6_q) : ScoreW'(soft6_q));
          halve = halve || (score[o][ScoreW-1] != score[o][ScoreW-2]);
        end
        if (halve) for (int unsigned o = 0; o < SecMax; o++) score[o] = score[o] >>> 1;
        if (sec.pairs + SecCountW'(1'b1) >= cfg_i.sec_window) begin
          sec.pairs = '0;
          sec_check6 = !row6_q.sec_done;
          sec_watch6 = row6_q.sec_done;
        end else begin
          sec.pairs = sec.pairs + SecCountW'(1'b1);
        end
      end

      // After a declaration or a host correction the dumps follow the new
      // offset once the bank has moved its index by the whole amount
      if (sec.waiting && !host_used6 && !sec_clear6) begin
        sec.wait_count = sec.wait_count + 1'b1;
        if ((pair_ok && !sec.host && !row6_q.sec.declare && sec.moved == sec.offset) ||
            (sec.wait_count == '1 && sec.host)) begin
          sec.waiting = 1'b0;
        end else if (sec.wait_count == '1 && room6 && !sec_declare6 && !sec_slip6) begin
          // The bank never moved by the declared amount
          sec_clear6 = 1'b1;
          sec.waiting = 1'b0;
          row6_d.sec_done = 1'b0;
          sec.pairs = '0;
          for (int unsigned o = 0; o < SecMax; o++) score[o] = '0;
        end
      end

      // Chips are learned by bank index
      sec.code[SecIdxW'(it.sec_index)] = it.sec_chip;
      sec.known[SecIdxW'(it.sec_index)] = 1'b1;
      for (int unsigned o = 0; o < SecMax; o++) row6_d.overlay[o*ScoreW+:ScoreW] = unsigned'(score[o]);
    end

    // A reset request of the mode machine clears every sync of the channel
    if (st.sync_reset && !reset_served_all[chan] && room6 && !sec_declare6 && !sec_slip6 && !sec_clear6) begin
      reset_used6 = 1'b1;
      row6_d.sec_done = 1'b0;
      row6_d.overlay = '0;
      sec.slips = '0;
      sec.declare = 1'b0;
      sec.waiting = 1'b0;
      sec.pairs = '0;
      bit_follow6 = 1'b0;
    end

    sec.last_index = it.sec_index;
    sec.last_chip = it.sec_chip;
    row6_d.sec = sec;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 7: row write and secondary events
  logic sec_declare7_q, sec_slip7_q, sec_clear7_q, bit_follow7_q, hist7_q, bias7_q;
  logic sec_check7_q, sec_watch7_q, found_used7_q, host_used7_q, reset_used7_q;
  logic [BitPeriodW-1:0] follow_phase7_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      row7_q <= row6_d;
      sec_declare7_q <= sec_declare6;
      sec_slip7_q <= sec_slip6;
      sec_clear7_q <= sec_clear6 || reset_used6;
      sec_check7_q <= sec_check6;
      sec_watch7_q <= sec_watch6;
      found_used7_q <= found_used6;
      host_used7_q <= host_used6;
      reset_used7_q <= reset_used6;
      bit_follow7_q <= bit_follow6;
      follow_phase7_q <= follow_phase6;
      hist7_q <= hist_mode6 && consec6_q && change6_q;
      bias7_q <= bias6;
    end
  end

  logic sec_push7;

  assign sec_push7 = row_we && (sec_declare7_q || sec_slip7_q || sec_clear7_q);

  // Stages 8 and 9: largest and second-largest bin or score. Scores enter
  // in offset binary, bins above zero, and offsets past the code at zero.
  logic hist8_q, hist9_q, hist10_q;
  logic check8_q, check9_q, watch8_q, watch9_q;
  logic bit_follow8_q, bit_follow9_q, bit_follow10_q;
  logic [BitPeriodW-1:0] follow_phase8_q, follow_phase9_q, bit_phase10_q;
  logic row_ok8_q, row_ok9_q, row_ok10_q;
  logic [ScoreW-1:0] peak_top, peak_second;
  logic [BitPeriodW-1:0] peak_index;
  logic [SecMax*ScoreW-1:0] peak_bins;

  always_comb begin
    peak_bins = '0;
    for (int unsigned b = 0; b < SecMax; b++) begin
      if (sec_check7_q || sec_watch7_q) begin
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

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      hist8_q <= hist7_q;
      check8_q <= sec_check7_q && row_we;
      watch8_q <= sec_watch7_q && row_we;
      bit_follow8_q <= bit_follow7_q;
      follow_phase8_q <= follow_phase7_q;
      row_ok8_q <= row_we;
    end
    if (valid_q[7]) begin
      hist9_q <= hist8_q;
      check9_q <= check8_q;
      watch9_q <= watch8_q;
      bit_follow9_q <= bit_follow8_q;
      follow_phase9_q <= follow_phase8_q;
      row_ok9_q <= row_ok8_q;
    end
  end

  // Stage 10: bit-sync decision and watch, secondary decisions and their events
  logic [ScoreW-1:0] lead9;
  logic bit_clear10_q, sec_found10_q, sec_lost10_q, sec_nowin10_q;
  logic [BitPeriodW-1:0] sec_offset10_q;

  assign lead9 = peak_top - peak_second;

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      chan_state_t st;
      st = state_all[item_q[9].chan[AddrW-1:0]];
      hist10_q <= hist9_q && !st.bit_sync && peak_top[ScoreW-1] &&
                  (peak_top[ScoreW-2:0] >= (ScoreW - 1)'(cfg_i.bit_count)) &&
                  (lead9 >= ScoreW'(cfg_i.bit_margin));
      bit_clear10_q <= hist9_q && st.bit_sync && (peak_index != st.bit_phase) &&
                       (lead9 >= ScoreW'(cfg_i.bit_watch));
      sec_found10_q <= check9_q && (lead9 >= ScoreW'(cfg_i.sec_mismatch));
      sec_nowin10_q <= check9_q && (lead9 < ScoreW'(cfg_i.sec_mismatch));
      sec_lost10_q <= watch9_q && (peak_index != '0) && (lead9 >= cfg_i.sec_watch);
      sec_offset10_q <= peak_index;
      bit_follow10_q <= bit_follow9_q;
      row_ok10_q <= row_ok9_q;
      bit_phase10_q <= bit_follow9_q ? follow_phase9_q : peak_index;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  logic bit_push10, bit_clear_push10, item10_current;

  assign item10_current = valid_q[9] && row_ok10_q && current(item_q[10].chan[AddrW-1:0], item_q[10].gen, state_all);
  assign bit_push10 = item10_current && (bit_follow10_q || (hist10_q && sync_room_i >= RoomW'(3'd4)));
  assign bit_clear_push10 = item10_current && !bit_push10 && bit_clear10_q && sync_room_i >= RoomW'(3'd4);

  // Per-channel requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q <= '0;
      found_clear_q <= '0;
      found_offset_q <= '0;
      host_q <= '0;
      reset_served_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) if (!state_i[c].sync_reset) reset_served_q[c] <= 1'b0;
      if (row_we) begin
        if (found_used7_q) found_q[item_q[7].chan[AddrW-1:0]] <= 1'b0;
        if (host_used7_q) host_q[item_q[7].chan[AddrW-1:0]][item_q[7].pilot] <= 1'b0;
        if (reset_used7_q) begin
          reset_served_q[item_q[7].chan[AddrW-1:0]] <= 1'b1;
          found_q[item_q[7].chan[AddrW-1:0]] <= 1'b0;
        end
      end
      if (item10_current && (sec_found10_q || sec_lost10_q)) begin
        found_q[item_q[10].chan[AddrW-1:0]] <= 1'b1;
        found_clear_q[item_q[10].chan[AddrW-1:0]] <= sec_lost10_q;
        found_offset_q[item_q[10].chan[AddrW-1:0]] <= sec_offset10_q;
      end
      if (host_valid) host_q[host_chan][1] <= host_all[host_chan][1] || cmd_i.pilot_corr.valid;
      if (host_valid) host_q[host_chan][0] <= host_all[host_chan][0] || cmd_i.data_corr.valid;
      if (clear_valid_i) begin
        found_q[clear_chan_i] <= 1'b0;
        host_q[clear_chan_i] <= '0;
      end
    end
  end

  // Sync events: secondary and clears on grid 3, bit on grid 2
  always_comb begin
    sync_push_o = 1'b0;
    sync_event_o = '0;
    if (sec_push7) begin
      sync_push_o = 1'b1;
      sync_event_o = '{
          chan: item_q[7].chan,
          gen: item_q[7].gen,
          kind: sec_declare7_q ? SyncSecDeclare : (sec_slip7_q ? SyncSecSlip : SyncClear),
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
      .signal_i   (row7_q.signal),
      .noise_i    (row7_q.noise),
      .epoch_len_i(item_q[7].epoch_len),
      .bias_i     (bias7_q ? BiasTable[item_q[7].period] : '0),
      .valid_o    (cn0_valid),
      .cn0_o      (cn0)
  );

  // Noise power of one prompt for the phase-lock detector. The sum holds
  // terms scaled by 1/1024, so E|n|^2 = snap 2^(10 - shift).
  localparam int unsigned LeadW = $clog2(Cn0SumW);

  logic [Cn0SumW-1:0] snap8_q;
  logic [LeadW-1:0] lead8_q;
  logic [3:0] snap_shift8_q;
  noise_t noise9_q;
  noise_t noise_q[10:Stages-1];

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      logic [LeadW-1:0] lead;
      lead = '0;
      for (int unsigned b = 0; b < Cn0SumW; b++) if (row7_q.noise_snap[b]) lead = LeadW'(b);
      snap8_q <= row7_q.noise_snap[Cn0SumW-1] ? '0 : unsigned'(row7_q.noise_snap);
      lead8_q <= lead;
      snap_shift8_q <= row7_q.snap_shift;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      logic [LeadW:0] top, floor;
      logic [Cn0SumW-1:0] mant;
      top = {1'b0, lead8_q} + (LeadW + 1)'(4'd10);
      floor = (LeadW + 1)'(NoiseMantW - 1) + {{(LeadW - 3) {1'b0}}, snap_shift8_q};
      if (top < floor) mant = snap8_q << (10 - snap_shift8_q);
      else if (lead8_q >= LeadW'(NoiseMantW - 1)) mant = snap8_q >> (lead8_q - LeadW'(NoiseMantW - 1));
      else mant = snap8_q << (LeadW'(NoiseMantW - 1) - lead8_q);
      noise9_q <= '{mant: NoiseMantW'(mant), expo: (top < floor) ? '0 : NoiseExpW'(top - floor)};
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    noise_q[10] <= noise9_q;
    for (int unsigned s = 11; s < Stages; s++) noise_q[s] <= noise_q[s-1];
  end

  // Result, carried from stage 7
  logic [Stages-1:8] settled_q, sec_done_q, clear_q, write_ok_q;
  logic [Stages-1:11] sec_wrap_q;

  always_ff @(posedge clk_i) begin
    settled_q[8] <= (15'(row7_q.count) << item_q[7].epoch_len) >= 15'(cfg_i.cn0_settle);
    sec_done_q[8] <= row7_q.sec_done;
    clear_q[8] <= sec_clear7_q && row_we;
    write_ok_q[8] <= row_we;
    for (int unsigned s = 9; s < Stages; s++) begin
      settled_q[s] <= settled_q[s-1];
      sec_done_q[s] <= sec_done_q[s-1];
      clear_q[s] <= (s == 11) ? clear_q[s-1] || bit_clear_push10 : clear_q[s-1];
      write_ok_q[s] <= write_ok_q[s-1];
    end
    sec_wrap_q[11] <= item10_current && sec_nowin10_q;
    for (int unsigned s = 12; s < Stages; s++) sec_wrap_q[s] <= sec_wrap_q[s-1];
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
        noise: noise_q[13],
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
