// Channel commands of the loop engine. A command sets the channel's
// generation table entry in the cycle it arrives, one per cycle. A start
// also marks the channel in two pending sets, one for the sum row and one for
// the estimator row, and keeps its start values in a per-channel RAM, so
// a later start of the same channel replaces an earlier one and a stop
// cancels it. Round-robin pickers hand the pending starts to the two
// pipelines in the cycles those can take them. The estimator's head row reads
// its start values from the RAM in the cycle after its pick.
`include "lgn_assert.svh"

module lgn_loop_starts
  import lgn_pkg::*;
  import lgn_track_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      cmd_valid_i,
    input chan_cmd_t cmd_i,

    output gen_t [NumChannels-1:0] gen_o,
    output logic [NumChannels-1:0] running_o,
    output gen_t [NumChannels-1:0] gen_next_o,
    output logic [NumChannels-1:0] running_next_o,
    output logic end_valid_o,
    output logic [AddrW-1:0] end_chan_o,
    output logic [NumChannels-1:0] start_pending_o,
    output logic [NumChannels-1:0] init_pending_o,

    output logic  start_valid_o,
    output chan_t start_chan_o,
    output gen_t  start_gen_o,
    input  logic  start_ready_i,

    output logic      init_valid_o,
    output est_init_t init_o,
    input  logic      init_ready_i
);

  typedef struct packed {
    logic signed [CarrFreqW-1:0] carr_freq;
    logic signed [CarrRateW-1:0] carr_rate;
    logic [CodeFreqW-1:0] code_freq;
    logic [RefIndexW-1:0] ref_index;
  } start_value_t;

  typedef struct packed {
    logic found;
    logic [AddrW-1:0] index;
  } pick_t;

  // First request above the last grant, else the first one
  function automatic pick_t rr_pick(logic [NumChannels-1:0] request, logic [AddrW-1:0] last);
    logic [NumChannels-1:0] above;
    rr_pick = '0;
    for (int unsigned c = 0; c < NumChannels; c++) above[c] = request[c] && (c > 32'(last));
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (request[c]) rr_pick = '{found: 1'b1, index: AddrW'(unsigned'(c))};
    end
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (above[c]) rr_pick = '{found: 1'b1, index: AddrW'(unsigned'(c))};
    end
  endfunction

  // Command decode
  logic cmd_known, cmd_start;
  logic [AddrW-1:0] cmd_chan;

  assign cmd_known = cmd_valid_i && (32'(cmd_i.chan) < NumChannels) &&
      (cmd_i.op == CmdStart || cmd_i.op == CmdStop);
  assign cmd_start = cmd_known && (cmd_i.op == CmdStart);
  assign cmd_chan = cmd_i.chan[AddrW-1:0];

  // Generation table
  gen_t [NumChannels-1:0] gen_d, gen_q;
  logic [NumChannels-1:0] running_d, running_q;

  always_comb begin
    gen_d = gen_q;
    running_d = running_q;
    if (cmd_known) begin
      gen_d[cmd_chan] = cmd_i.gen;
      running_d[cmd_chan] = cmd_start;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      running_q <= '0;
    end else begin
      gen_q <= gen_d;
      running_q <= running_d;
    end
  end

  assign gen_o = gen_q;
  assign running_o = running_q;
  assign gen_next_o = gen_d;
  assign running_next_o = running_d;
  assign end_valid_o = cmd_known;
  assign end_chan_o = cmd_chan;

  // Reads by channel number see 2^AddrW entries, zero past the last channel
  localparam int unsigned Slots = 2 ** AddrW;

  gen_t [Slots-1:0] gen_all;

  for (genvar c = 0; c < Slots; c++) begin : g_slot
    if (c < NumChannels) begin : g_channel
      assign gen_all[c] = gen_q[c];
    end else begin : g_none
      assign gen_all[c] = '0;
    end
  end

  // Pending starts of the sum rows
  logic [NumChannels-1:0] sum_pending_q;
  logic [Slots-1:0] sum_pending_all;
  logic sum_head_valid_q, sum_live, sum_fire;
  logic [AddrW-1:0] sum_head_q;
  pick_t sum_pick;

  for (genvar c = 0; c < Slots; c++) begin : g_sum_pending
    if (c < NumChannels) begin : g_channel
      assign sum_pending_all[c] = sum_pending_q[c];
    end else begin : g_none
      assign sum_pending_all[c] = '0;
    end
  end
  assign sum_live = sum_head_valid_q && sum_pending_all[sum_head_q];
  assign sum_fire = sum_live && start_ready_i;
  assign sum_pick = rr_pick(sum_pending_q, sum_head_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_pending_q <= '0;
      sum_head_valid_q <= 1'b0;
      sum_head_q <= '0;
    end else begin
      if (sum_fire) sum_pending_q[sum_head_q] <= 1'b0;
      if (cmd_known) sum_pending_q[cmd_chan] <= cmd_start;

      // A new head is picked in the cycle after the last one left
      if (sum_fire || !sum_live) begin
        sum_head_valid_q <= sum_pick.found && !sum_fire;
        if (sum_pick.found && !sum_fire) sum_head_q <= sum_pick.index;
      end
    end
  end

  assign start_valid_o = sum_live;
  assign start_chan_o = chan_t'(sum_head_q);
  assign start_gen_o = gen_all[sum_head_q];
  assign start_pending_o = sum_pending_q;

  // Pending starts of the estimator rows. The head row is read from the RAM
  // when it is picked, so a command for the head channel drops the head and
  // the channel is picked again with its new values. A start's write has the
  // RAM port first, and the pick waits a cycle for it.
  logic [NumChannels-1:0] init_pending_q;
  logic [Slots-1:0] init_pending_all;
  logic init_head_valid_q, init_loaded_q, init_read_q;
  logic init_held, init_live, init_fire, init_hit, init_take;
  est_init_t init_head_q;
  pick_t init_pick;
  start_value_t value_wdata, value_rdata;

  assign value_wdata = '{
          carr_freq: cmd_i.carr_freq,
          carr_rate: cmd_i.carr_rate,
          code_freq: cmd_i.code_freq,
          ref_index: cmd_i.start_index[RefIndexW-1:0] - UpdateDelaySamples
      };

  // A value is read only after the start that wrote it, so the RAM needs no reset
  lgn_ram_sp #(
      .Depth(NumChannels),
      .Width($bits(start_value_t))
  ) u_values (
      .clk_i  (clk_i),
      .req_i  (cmd_start || init_take),
      .we_i   (cmd_start),
      .addr_i (cmd_start ? cmd_chan : init_pick.index),
      .wdata_i(value_wdata),
      .rdata_o(value_rdata)
  );

  for (genvar c = 0; c < Slots; c++) begin : g_init_pending
    if (c < NumChannels) begin : g_channel
      assign init_pending_all[c] = init_pending_q[c];
    end else begin : g_none
      assign init_pending_all[c] = '0;
    end
  end
  assign init_hit = cmd_known && (cmd_chan == init_head_q.chan[AddrW-1:0]);
  assign init_held = init_head_valid_q && init_pending_all[init_head_q.chan[AddrW-1:0]];
  assign init_live = init_held && init_loaded_q;
  assign init_fire = init_live && init_ready_i;
  assign init_pick = rr_pick(init_pending_q, init_head_q.chan[AddrW-1:0]);
  assign init_take = init_pick.found && !init_fire && !init_hit && !cmd_start &&
      !(cmd_known && cmd_chan == init_pick.index) && (init_fire || !init_held || init_hit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_pending_q <= '0;
      init_head_valid_q <= 1'b0;
      init_loaded_q <= 1'b0;
      init_read_q <= 1'b0;
      init_head_q <= '0;
    end else begin
      if (init_fire) init_pending_q[init_head_q.chan[AddrW-1:0]] <= 1'b0;
      if (cmd_known) init_pending_q[cmd_chan] <= cmd_start;

      // The values arrive in the cycle after the pick
      init_read_q <= init_take;
      if (init_read_q) begin
        init_loaded_q <= 1'b1;
        init_head_q.row.freq <= FreqStateW'(value_rdata.carr_freq) <<< 16;
        init_head_q.row.rate <= RateStateW'(value_rdata.carr_rate) <<< 16;
        init_head_q.row.rate_word <= value_rdata.carr_rate;
        init_head_q.row.code <= $signed({16'd0, value_rdata.code_freq}) <<< 16;
        init_head_q.row.ref_index <= value_rdata.ref_index;
      end

      if (init_fire || !init_held || init_hit) begin
        init_head_valid_q <= init_take;
        if (init_take) begin
          init_loaded_q <= 1'b0;
          init_head_q.chan <= chan_t'(init_pick.index);
          init_head_q.row <= '{gen: gen_all[init_pick.index], default: '0};
        end
      end
    end
  end

  assign init_valid_o = init_live && !init_hit;
  assign init_pending_o = init_pending_q;
  assign init_o = init_head_q;

  // Age of every pending start, for the entry bound
`ifndef SYNTHESIS
  int unsigned age_q[NumChannels];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '{default: 0};
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (!sum_pending_q[c] || (cmd_known && cmd_chan == AddrW'(c))) age_q[c] <= 0;
        else age_q[c] <= age_q[c] + 1;
      end
    end
  end
`endif

  // Assertions
  for (genvar c = 0; c < NumChannels; c++) begin : g_age
    `LGN_ASSERT(a_start_enters, age_q[c] < 4 * NumChannels + 8)
  end
  `LGN_ASSERT_KNOWN(a_cmd_valid_known, cmd_valid_i)
  `LGN_ASSERT(a_cmd_known, cmd_valid_i |-> !$isunknown(cmd_i))
  `LGN_ASSERT(a_start_current, start_valid_o |-> running_q[sum_head_q])
  `LGN_ASSERT(
      a_init_current,
      init_valid_o |-> running_q[init_head_q.chan[AddrW-1:0]] && init_head_q.row.gen == gen_q[init_head_q.chan[AddrW-1:0]])
  `LGN_ASSERT(a_pending_running, ((sum_pending_q | init_pending_q) & ~running_q) == '0)
  `LGN_ASSERT(a_init_loaded, init_read_q |-> init_head_valid_q)
  `LGN_COVER(c_all_pending, &sum_pending_q)
  `LGN_COVER(c_pick_waits, init_pick.found && cmd_start && !init_held)

endmodule
