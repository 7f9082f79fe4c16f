// Loop engine: coherent sums, discriminators and estimator for all channels.
// Channel commands set the generation table at once and queue the start
// values for both context RAMs. The closed intervals travel through the
// discriminators, and their gain sets wait beside them in a FIFO that is as
// deep as the discriminator latency needs.
`include "lgn_assert.svh"

module lgn_loop_engine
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

    input chan_cfg_t  [NumChannels-1:0] cfg_i,
    input track_cfg_t [NumChannels-1:0] track_cfg_i,

    output logic                           pend_req_o,
    output logic         [      AddrW-1:0] pend_chan_o,
    input  pending_set_t                   pend_rdata_i,
    input  logic         [NumChannels-1:0] pend_valid_i,
    output logic                           pend_busy_o,

    output logic decision_valid_o,
    output logic [AddrW-1:0] decision_chan_o,
    output logic decision_take_o,
    output drop_e decision_drop_o,

    output logic                     status_valid_o,
    output logic         [AddrW-1:0] status_chan_o,
    output loop_status_t             status_o,

    output gen_t [NumChannels-1:0] gen_o,
    output logic [NumChannels-1:0] running_o,

    output logic        update_valid_o,
    output nco_update_t update_o,

    output logic stale_dump_o,
    output logic mode_change_o
);

  // Commands come from register writes, several cycles apart. Start items
  // leave one per four cycles and start rows within two cycles.
  localparam int unsigned CmdDepth = 8;
  localparam int unsigned InitDepth = 4;
  // Intervals inside the discriminators, plus one, rounded up to a power of two
  localparam int unsigned SideDepth = 1 << $clog2((lgn_discrim_pkg::Latency + 3) / 4 + 1);

  typedef struct packed {
    chan_t chan;
    gen_t  gen;
  } start_item_t;

  // Generation table
  gen_t [NumChannels-1:0] gen_q;
  logic [NumChannels-1:0] running_q;
  logic cmd_known;

  assign cmd_known = cmd_valid_i && (32'(cmd_i.chan) < NumChannels) &&
      (cmd_i.op == CmdStart || cmd_i.op == CmdStop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      running_q <= '0;
    end else if (cmd_known) begin
      gen_q[cmd_i.chan[AddrW-1:0]] <= cmd_i.gen;
      running_q[cmd_i.chan[AddrW-1:0]] <= (cmd_i.op == CmdStart);
    end
  end

  assign gen_o = gen_q;
  assign running_o = running_q;

  // Start items for the sum rows
  logic start_push, start_empty, start_full, start_pop, start_overflow;
  logic [$clog2(CmdDepth+1)-1:0] start_count;
  start_item_t start_head;

  assign start_push = cmd_known && (cmd_i.op == CmdStart);

`ifndef SYNTHESIS
  // Starts of the last three cycles, for the spacing check
  logic [2:0] start_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_history_q <= '0;
    else start_history_q <= {start_history_q[1:0], start_push};
  end
`endif

  lgn_fifo #(
      .Width($bits(start_item_t)),
      .Depth(CmdDepth)
  ) u_start_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (start_push),
      .data_i    ({cmd_i.chan, cmd_i.gen}),
      .pop_i     (start_pop),
      .data_o    (start_head),
      .empty_o   (start_empty),
      .full_o    (start_full),
      .overflow_o(start_overflow),
      .count_o   (start_count)
  );

  // Start values for the estimator rows
  est_init_t init_in, init_head;
  logic init_empty, init_full, init_pop, init_overflow;
  logic [$clog2(InitDepth+1)-1:0] init_count;

  always_comb begin
    init_in.chan = cmd_i.chan;
    init_in.row = '{
        gen: cmd_i.gen,
        freq: FreqStateW'(cmd_i.carr_freq) <<< 16,
        rate: RateStateW'(cmd_i.carr_rate) <<< 16,
        prop: '0,
        rate_word: cmd_i.carr_rate,
        code: $signed({16'd0, cmd_i.code_freq}) <<< 16,
        ref_index: cmd_i.start_index[RefIndexW-1:0] - UpdateDelaySamples,
        aid_on: 1'b0
    };
  end

  lgn_fifo #(
      .Width($bits(est_init_t)),
      .Depth(InitDepth)
  ) u_init_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (start_push),
      .data_i    (init_in),
      .pop_i     (init_pop),
      .data_o    (init_head),
      .empty_o   (init_empty),
      .full_o    (init_full),
      .overflow_o(init_overflow),
      .count_o   (init_count)
  );

  // Sums
  logic start_ready;
  logic sum_valid;
  discrim_in_t sum_out;
  interval_t sum_interval;

  assign start_pop = !start_empty && start_ready;

  lgn_epoch_sum #(
      .NumChannels(NumChannels)
  ) u_sum (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dump_valid_i    (dump_valid_i),
      .dump_i          (dump_i),
      .dump_ready_o    (dump_ready_o),
      .start_valid_i   (!start_empty),
      .start_chan_i    (start_head.chan),
      .start_gen_i     (start_head.gen),
      .start_ready_o   (start_ready),
      .gen_i           (gen_q),
      .running_i       (running_q),
      .track_cfg_i     (track_cfg_i),
      .cfg_i           (cfg_i),
      .pend_req_o      (pend_req_o),
      .pend_chan_o     (pend_chan_o),
      .pend_rdata_i    (pend_rdata_i),
      .pend_valid_i    (pend_valid_i),
      .pend_busy_o     (pend_busy_o),
      .decision_valid_o(decision_valid_o),
      .decision_chan_o (decision_chan_o),
      .decision_take_o (decision_take_o),
      .decision_drop_o (decision_drop_o),
      .status_valid_o  (status_valid_o),
      .status_chan_o   (status_chan_o),
      .status_o        (status_o),
      .mode_change_o   (mode_change_o),
      .stale_dump_o    (stale_dump_o),
      .discrim_valid_o (sum_valid),
      .discrim_o       (sum_out),
      .interval_o      (sum_interval)
  );

  // Discriminators, with the interval data waiting beside them
  logic disc_valid;
  discrim_out_t disc_out;
  interval_t side_head;
  logic side_empty, side_full, side_overflow;
  logic [$clog2(SideDepth+1)-1:0] side_count;

  lgn_discrim u_discrim (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sum_valid),
      .in_i   (sum_out),
      .valid_o(disc_valid),
      .out_o  (disc_out)
  );

  lgn_fifo #(
      .Width($bits(interval_t)),
      .Depth(SideDepth)
  ) u_side_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (sum_valid),
      .data_i    (sum_interval),
      .pop_i     (disc_valid),
      .data_o    (side_head),
      .empty_o   (side_empty),
      .full_o    (side_full),
      .overflow_o(side_overflow),
      .count_o   (side_count)
  );

  // Estimator
  logic init_ready;

  assign init_pop = !init_empty && init_ready;

  lgn_estimator #(
      .NumChannels(NumChannels)
  ) u_estimator (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .discrim_valid_i(disc_valid),
      .discrim_i      (disc_out),
      .interval_i     (side_head),
      .init_valid_i   (!init_empty),
      .init_i         (init_head),
      .init_ready_o   (init_ready),
      .gen_i          (gen_q),
      .running_i      (running_q),
      .update_valid_o (update_valid_o),
      .update_o       (update_o)
  );

  // Assertions
  `LGN_ASSERT_NEVER(a_start_overflow, start_overflow)
  `LGN_ASSERT_NEVER(a_init_overflow, init_overflow)
  // Starts come at least four cycles apart, so neither queue fills
  `LGN_ASSERT(a_start_spacing, start_push |-> start_history_q == '0)
  `LGN_ASSERT_NEVER(a_start_never_full, start_full)
  `LGN_ASSERT_NEVER(a_init_never_full, init_full)
  `LGN_ASSERT_NEVER(a_side_overflow, side_overflow)
  `LGN_ASSERT(a_side_bound, side_count <= ($bits(side_count))'((lgn_discrim_pkg::Latency + 3) / 4))
  `LGN_COVER(c_starts_queued, start_count > 1)
  `LGN_COVER(c_inits_queued, init_count > 1)
  `LGN_ASSERT_NEVER(a_side_never_full, side_full)
  `LGN_ASSERT(a_side_ready, disc_valid |-> !side_empty)
  `LGN_ASSERT(a_tag_matches,
              disc_valid |-> disc_out.tag == DiscrimTagW'({side_head.gen, side_head.chan}))
  `LGN_ASSERT_KNOWN(a_cmd_valid_known, cmd_valid_i)
  `LGN_ASSERT(a_cmd_known, cmd_valid_i |-> !$isunknown(cmd_i))

endmodule
