// Aiding commands of channel control. We take one record at a time from the aiding
// receiver, scale its terms to L5 while it waits, and decide it in the first cycle that
// channel control marks free: a record for a running channel becomes a CmdAid at the
// channel's band and generation, any other record is dropped.
`include "lgn_assert.svh"

module lgn_aid_cmd
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     aid_valid_i,
    input  aid_req_t aid_i,
    output logic     aid_ready_o,

    // Channel state of the waiting record, looked up by channel control
    input  logic  free_i,
    output chan_t chan_o,
    input  logic  running_i,
    input  band_e band_i,
    input  gen_t  gen_i,

    output logic      take_o,
    output chan_cmd_t cmd_o,
    output logic      accept_o,
    output logic      drop_o,

    output logic                     jerk_valid_o,
    output lgn_track_pkg::aid_jerk_t jerk_o
);

  logic busy_q;
  logic release_q;
  logic start_q;
  logic ready_q;
  aid_req_t aid_q;
  logic freq_valid;
  logic rate_valid;
  logic signed [AidFreqW-1:0] freq_l5;
  logic signed [AidRateW-1:0] rate_l5;
  logic take;
  aid_terms_t terms;
  logic accept_q;
  logic drop_q;
  logic jerk_valid_q;
  lgn_track_pkg::aid_jerk_t jerk_q;

  assign aid_ready_o = !busy_q;
  assign take = ready_q && free_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      release_q <= 1'b0;
      start_q   <= 1'b0;
      ready_q   <= 1'b0;
      aid_q     <= '0;
    end else begin
      start_q <= aid_valid_i && !busy_q;
      if (aid_valid_i && !busy_q) begin
        busy_q <= 1'b1;
        aid_q  <= aid_i;
      end
      if (rate_valid) ready_q <= 1'b1;

      // The next record waits one more cycle, so that two decisions are at least a
      // sample period apart. A bank takes one CmdAid per channel and pass, and a second
      // one within the same sample would replace the first.
      release_q <= take;
      if (take) ready_q <= 1'b0;
      if (release_q) busy_q <= 1'b0;
    end
  end

  // L5 terms
  lgn_aid_scale #(
      .Width(AidFreqW)
  ) u_scale_freq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(start_q),
      .value_i(aid_q.terms.freq),
      .valid_o(freq_valid),
      .value_o(freq_l5)
  );

  lgn_aid_scale #(
      .Width(AidRateW)
  ) u_scale_rate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(start_q),
      .value_i(aid_q.terms.rate),
      .valid_o(rate_valid),
      .value_o(rate_l5)
  );

  // Decision
  always_comb begin
    terms = aid_q.terms;
    if (band_i == BandL5) begin
      terms.freq = freq_l5;
      terms.rate = rate_l5;
    end
    cmd_o = '0;
    cmd_o.op = CmdAid;
    cmd_o.chan = aid_q.chan;
    cmd_o.gen = gen_i;
    cmd_o.aid = terms;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
      drop_q <= 1'b0;
      jerk_valid_q <= 1'b0;
      jerk_q <= '0;
    end else begin
      accept_q <= take && running_i;
      drop_q <= take && !running_i;
      jerk_valid_q <= take && running_i && aid_q.terms.on;
      if (take) jerk_q <= '{chan: aid_q.chan, jerk: aid_q.jerk};
    end
  end

  assign chan_o = aid_q.chan;
  assign take_o = take;
  assign accept_o = accept_q;
  assign drop_o = drop_q;
  assign jerk_valid_o = jerk_valid_q;
  assign jerk_o = jerk_q;

  `LGN_ASSERT(a_take_busy, take |-> busy_q && !start_q && !release_q)
  `LGN_ASSERT(a_decisions_apart, take |-> !$past(take, 1) && !$past(take, 2) && !$past(take, 3) &&
                                          !$past(take, 4) && !$past(take, 5) && !$past(take, 6) &&
                                          !$past(take, 7))
  `LGN_ASSERT(a_scaled_together, freq_valid == rate_valid)
  `LGN_ASSERT(a_one_outcome, !(accept_o && drop_o))
  `LGN_ASSERT_KNOWN(a_take_known, {aid_valid_i, free_i})

endmodule
