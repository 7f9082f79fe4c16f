// Loop engine: coherent sums, discriminators and estimator for all channels.
// Channel commands set the generation table at once and leave pending starts
// for both context RAMs. The closed intervals travel through the
// discriminators, and their gain sets wait beside them in a FIFO that is as
// deep as the discriminator latency needs. No observation or update leaves
// for a generation that is no longer its channel's in the cycle it leaves.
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
    output logic [NumChannels-1:0] start_pending_o,

    output logic        update_valid_o,
    output nco_update_t update_o,

    output logic       epoch_valid_o,
    output epoch_obs_t epoch_obs_o,

    output logic          itv_valid_o,
    output interval_obs_t itv_obs_o,

    output logic                        corr_take_o,
    output logic            [AddrW-1:0] corr_chan_o,
    input  sec_correction_t             data_corr_i,
    input  sec_correction_t             pilot_corr_i,

    output logic             step_take_o,
    output logic [AddrW-1:0] step_chan_o,
    input  logic             step_wait_i,
    input  logic             step_down_i,

    output logic stale_dump_o,
    output logic mode_change_o,

    output logic [NumChannels-1:0][BitPeriodW-1:0] wrap_offset_o
);

  // Intervals inside the discriminators, plus one, rounded up to a power of two
  localparam int unsigned SideDepth = 1 << $clog2((lgn_discrim_pkg::Latency + 3) / 4 + 1);

  // Generation table and pending starts
  gen_t [NumChannels-1:0] gen_q, gen_next;
  logic [NumChannels-1:0] running_q, running_next, init_pending;
  logic end_valid;
  logic [AddrW-1:0] end_chan;
  logic start_valid, start_ready, init_valid, init_ready;
  chan_t start_chan;
  gen_t start_gen;
  est_init_t init_head;

  lgn_loop_starts #(
      .NumChannels(NumChannels)
  ) u_starts (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_i          (cmd_i),
      .gen_o          (gen_q),
      .running_o      (running_q),
      .gen_next_o     (gen_next),
      .running_next_o (running_next),
      .end_valid_o    (end_valid),
      .end_chan_o     (end_chan),
      .start_pending_o(start_pending_o),
      .init_pending_o (init_pending),
      .start_valid_o  (start_valid),
      .start_chan_o   (start_chan),
      .start_gen_o    (start_gen),
      .start_ready_i  (start_ready),
      .init_valid_o   (init_valid),
      .init_o         (init_head),
      .init_ready_i   (init_ready)
  );

  assign gen_o = gen_q;
  assign running_o = running_q;

  // Reads by channel number see 2^AddrW entries, zero past the last channel
  localparam int unsigned Slots = 2 ** AddrW;

  gen_t [Slots-1:0] gen_all, gen_next_all;
  logic [Slots-1:0] running_all, running_next_all;

  for (genvar c = 0; c < Slots; c++) begin : g_slot
    if (c < NumChannels) begin : g_channel
      assign gen_all[c] = gen_q[c];
      assign running_all[c] = running_q[c];
      assign gen_next_all[c] = gen_next[c];
      assign running_next_all[c] = running_next[c];
    end else begin : g_none
      assign gen_all[c] = '0;
      assign running_all[c] = '0;
      assign gen_next_all[c] = '0;
      assign running_next_all[c] = '0;
    end
  end

  // Sums
  logic sum_valid, epoch_valid;
  discrim_in_t sum_out;
  interval_t sum_interval;

  lgn_epoch_sum #(
      .NumChannels(NumChannels)
  ) u_sum (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dump_valid_i    (dump_valid_i),
      .dump_i          (dump_i),
      .dump_ready_o    (dump_ready_o),
      .start_valid_i   (start_valid),
      .start_chan_i    (start_chan),
      .start_gen_i     (start_gen),
      .start_ready_o   (start_ready),
      .gen_i           (gen_all),
      .running_i       (running_all),
      .track_cfg_i     (track_cfg_i),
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
      .epoch_valid_o   (epoch_valid),
      .epoch_obs_o     (epoch_obs_o),
      .discrim_valid_o (sum_valid),
      .discrim_o       (sum_out),
      .interval_o      (sum_interval),
      .wrap_offset_o   (wrap_offset_o)
  );

  // Discriminators, with the interval data and its prompt sum waiting beside them
  typedef struct packed {
    interval_t interval;
    cplx_sum_t prompt;
  } side_t;

  logic disc_valid;
  discrim_out_t disc_out;
  side_t side_in, side_out;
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

  assign side_in   = '{interval: sum_interval, prompt: '{i: sum_out.ip, q: sum_out.qp}};
  assign side_head = side_out.interval;

  lgn_fifo #(
      .Width($bits(side_t)),
      .Depth(SideDepth)
  ) u_side_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (sum_valid),
      .data_i    (side_in),
      .pop_i     (disc_valid),
      .data_o    (side_out),
      .empty_o   (side_empty),
      .full_o    (side_full),
      .overflow_o(side_overflow),
      .count_o   (side_count)
  );

  // Estimator
  logic update_valid;

  lgn_estimator #(
      .NumChannels(NumChannels)
  ) u_estimator (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .discrim_valid_i(disc_valid),
      .discrim_i      (disc_out),
      .interval_i     (side_head),
      .init_valid_i   (init_valid),
      .init_i         (init_head),
      .init_ready_o   (init_ready),
      .gen_i          (gen_next_all),
      .running_i      (running_next_all),
      .corr_take_o    (corr_take_o),
      .corr_chan_o    (corr_chan_o),
      .data_corr_i    (data_corr_i),
      .pilot_corr_i   (pilot_corr_i),
      .step_take_o    (step_take_o),
      .step_chan_o    (step_chan_o),
      .step_wait_i    (step_wait_i),
      .step_down_i    (step_down_i),
      .update_valid_o (update_valid),
      .update_o       (update_o)
  );

  // Interval observations for the lock unit
  logic itv_valid_q;
  interval_obs_t itv_obs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itv_valid_q <= 1'b0;
      itv_obs_q   <= '0;
    end else begin
      itv_valid_q <= disc_valid && running_next_all[side_head.chan[AddrW-1:0]] &&
          (gen_next_all[side_head.chan[AddrW-1:0]] == side_head.gen);
      if (disc_valid) begin
        itv_obs_q <= '{
            chan: side_head.chan,
            gen: side_head.gen,
            t: side_head.set.t,
            loop_mode: side_head.set.mode,
            phase: disc_out.phase,
            freq: disc_out.freq,
            prompt: side_out.prompt,
            settle: side_head.set.settle
        };
      end
    end
  end

  // Generation at the send cycle. Each stream was checked a cycle early
  // against the table as this cycle's command leaves it, so only a command of
  // the send cycle itself can still end the item's generation.
  logic epoch_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) epoch_live_q <= 1'b0;
    else epoch_live_q <= running_next_all[dump_i.chan[AddrW-1:0]] &&
        (gen_next_all[dump_i.chan[AddrW-1:0]] == dump_i.gen);
  end

  assign epoch_valid_o = epoch_valid && epoch_live_q &&
      !(end_valid && end_chan == epoch_obs_o.chan[AddrW-1:0]);
  assign update_valid_o = update_valid && !(end_valid && end_chan == update_o.chan[AddrW-1:0]);
  assign itv_valid_o = itv_valid_q && !(end_valid && end_chan == itv_obs_q.chan[AddrW-1:0]);
  assign itv_obs_o = itv_obs_q;

  // Carrier state across a change of set. A take, and a change of T or mode,
  // happen in the sum part only, so the estimator row of the channel must keep
  // its frequency, rate and phase terms over that cycle. Only an interval's
  // own update or a start may write them. The rows are mirrored as written.
`ifndef SYNTHESIS
  typedef struct packed {
    logic signed [FreqStateW-1:0] freq;
    logic signed [RateStateW-1:0] rate;
    logic signed [PropW-1:0] prop;
    logic signed [CarrRateW-1:0] rate_word;
  } carrier_t;

  carrier_t carrier_q[Slots];
  carrier_t carrier_before_q, est_carrier;
  logic est_we, set_event, own_write, carrier_kept;
  logic [AddrW-1:0] est_addr, set_chan, set_chan_q;

  assign est_we = u_estimator.ram_we;
  assign est_addr = u_estimator.ram_addr;
  assign est_carrier = '{
          freq: u_estimator.ram_wdata.freq,
          rate: u_estimator.ram_wdata.rate,
          prop: u_estimator.ram_wdata.prop,
          rate_word: u_estimator.ram_wdata.rate_word
      };
  assign set_chan = u_sum.item2_q.chan[AddrW-1:0];
  assign set_event = u_sum.valid_q[2] && u_sum.item2_current && !u_sum.item2_q.start &&
      (u_sum.take || u_sum.set_next.t != u_sum.row2_q.set.t ||
       u_sum.set_next.mode != u_sum.row2_q.set.mode);
  assign own_write = (u_estimator.write11 && u_estimator.iv_q[11].chan[AddrW-1:0] == set_chan) ||
      (init_valid && init_ready && init_head.chan[AddrW-1:0] == set_chan);

  always_ff @(posedge clk_i) begin
    if (est_we) carrier_q[est_addr] <= est_carrier;
    carrier_before_q <= carrier_q[set_chan];
    set_chan_q <= set_chan;
  end

  assign carrier_kept = (carrier_q[set_chan_q] === carrier_before_q);
`endif

  // Assertions
  `LGN_ASSERT(a_set_change_keeps_carrier,
              set_event && !own_write |=> carrier_kept)
  `LGN_ASSERT(a_set_change_writes_nothing,
              set_event && est_we && est_addr == set_chan |-> own_write)
  `LGN_COVER(c_set_change, set_event)
  `LGN_ASSERT(a_itv_rate, itv_valid_o |=> !itv_valid_o ##1 !itv_valid_o ##1 !itv_valid_o)
  `LGN_ASSERT(a_epoch_rate, epoch_valid_o |=> !epoch_valid_o ##1 !epoch_valid_o ##1 !epoch_valid_o)
  `LGN_ASSERT_NEVER(a_side_overflow, side_overflow)
  `LGN_ASSERT(a_side_bound, side_count <= ($bits(side_count))'((lgn_discrim_pkg::Latency + 3) / 4))
  `LGN_ASSERT_NEVER(a_side_never_full, side_full)
  `LGN_ASSERT(a_side_ready, disc_valid |-> !side_empty)
  `LGN_ASSERT(a_epoch_of_dump, epoch_valid |-> epoch_obs_o.chan == $past(dump_i.chan) &&
                                               epoch_obs_o.gen == $past(dump_i.gen))
  `LGN_ASSERT(a_tag_matches,
              disc_valid |-> disc_out.tag == DiscrimTagW'({side_head.gen, side_head.chan}))
  `LGN_ASSERT(
      a_init_before_interval,
      disc_valid && gen_q[side_head.chan[AddrW-1:0]] == side_head.gen |-> !init_pending[side_head.chan[AddrW-1:0]])

endmodule
