// Loop estimator of the loop engine.
// Each discriminator result reads the channel's estimator row, propagates the
// frequency at the NCO's own rate over the samples since the last update,
// adds the PLL, FLL and DLL terms in physical units and writes the row back
// eleven cycles later. The update leaves one cycle after the write. Start values
// are written into the free cycles of the single RAM port. A waiting false-lock
// step adds half a cycle over the interval's samples to the frequency state.
`include "lgn_assert.svh"

module lgn_estimator
  import lgn_pkg::*;
  import lgn_track_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels),
    localparam int unsigned Slots = 2 ** AddrW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic discrim_valid_i,
    // The tag and the magnitudes are not used by the estimator
    /* verilator lint_off UNUSEDSIGNAL */
    input discrim_out_t discrim_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input interval_t    interval_i,

    input  logic      init_valid_i,
    input  est_init_t init_i,
    output logic      init_ready_o,

    input gen_t [Slots-1:0] gen_i,
    input logic [Slots-1:0] running_i,

    output logic                        corr_take_o,
    output logic            [AddrW-1:0] corr_chan_o,
    input  sec_correction_t             data_corr_i,
    input  sec_correction_t             pilot_corr_i,

    output logic             step_take_o,
    output logic [AddrW-1:0] step_chan_o,
    input  logic             step_wait_i,
    input  logic             step_down_i,

    output logic        update_valid_o,
    output nco_update_t update_o
);


  localparam int unsigned Stages = 11;
  localparam int unsigned ProdW = 32;
  localparam int unsigned FreqTermW = FreqStateW;
  localparam int unsigned RateTermW = RateStateW + 27;
  localparam int unsigned DeltaW = FreqStateW + 1;
  localparam int unsigned RateProdW = CarrRateW + SampleCountW;
  localparam int unsigned PhaseTermW = 25;
  localparam int unsigned WideW = FreqStateW + 1;

  localparam logic [SampleCountW-1:0] MaxCount = '1;

  // Half a cycle over N samples, 2^63 / N. N = M 2^L with M in [1, 2) has
  // 1/M from a 256-entry table and one Newton step, x1 = x0 (2 - M x0).
  localparam int unsigned LeadW = $clog2(SampleCountW);
  localparam int unsigned SeedW = 12;
  localparam int unsigned ProductW = SampleCountW + SeedW;
  localparam int unsigned ErrorW = ProductW - SeedW + 1;
  localparam int unsigned RecipW = SampleCountW;
  localparam int unsigned StepW = FreqStateW - 1;

  function automatic logic [255:0][SeedW-1:0] seed_table();
    for (int unsigned i = 0; i < 256; i++) begin
      int unsigned den;
      den = 513 + 2 * i;
      seed_table[i] = SeedW'((32'd4194304 + den) / (2 * den));
    end
  endfunction

  localparam logic [255:0][SeedW-1:0] SeedTable = seed_table();
  localparam logic [CodeFreqW-1:0] MaxCode = '1;

  // Saturation helpers
  function automatic logic signed [FreqStateW-1:0] sat64(logic signed [FreqStateW+2:0] value);
    logic signed [FreqStateW+2:0] max_v, min_v;
    max_v = (FreqStateW + 3)'({1'b0, {(FreqStateW - 1) {1'b1}}});
    min_v = -max_v - 1;
    if (value > max_v) return $signed(max_v[FreqStateW-1:0]);
    if (value < min_v) return $signed(min_v[FreqStateW-1:0]);
    return $signed(value[FreqStateW-1:0]);
  endfunction

  function automatic logic signed [RateStateW-1:0] sat48(logic signed [RateTermW+1:0] value);
    logic signed [RateTermW+1:0] max_v, min_v;
    max_v = (RateTermW + 2)'({1'b0, {(RateStateW - 1) {1'b1}}});
    min_v = -max_v - 1;
    if (value > max_v) return $signed(max_v[RateStateW-1:0]);
    if (value < min_v) return $signed(min_v[RateStateW-1:0]);
    return $signed(value[RateStateW-1:0]);
  endfunction

  function automatic logic signed [15:0] sat16(logic signed [PhaseTermW:0] value);
    if (value > (PhaseTermW + 1)'(32767)) return 16'sh7fff;
    if (value < -(PhaseTermW + 1)'(32768)) return 16'sh8000;
    return $signed(value[15:0]);
  endfunction

  // Gain products split on the mantissa byte, summed in the next stage
  localparam int unsigned GainPartW = 16 + 9;

  typedef struct packed {
    logic signed [GainPartW-1:0] low;
    logic signed [GainPartW-1:0] high;
  } gain_part_t;

  function automatic gain_part_t gain_partial(logic signed [15:0] value,
                                              logic [GainMantW-1:0] mant);
    gain_partial.low  = GainPartW'(value) * GainPartW'($signed({1'b0, mant[7:0]}));
    gain_partial.high = GainPartW'(value) * GainPartW'($signed({1'b0, mant[15:8]}));
  endfunction

  function automatic logic signed [ProdW-1:0] gain_combine(gain_part_t part);
    return ProdW'(part.low) + (ProdW'(part.high) <<< 8);
  endfunction

  // Rate-by-count products split on the count's bytes
  localparam int unsigned CountParts = SampleCountW / 8;
  localparam int unsigned RateLowPartW = 16 + 8;
  localparam int unsigned RateHighPartW = 17 + 8 + 1;

  // Three-input sums as a carry-save step and two registered halves over
  // three stages, wide enough for the rate state update (the narrower
  // proportional difference uses the low bits)
  localparam int unsigned RateAccW = RateTermW + 2;
  localparam int unsigned RateLowW = RateAccW / 2;
  localparam int unsigned RateHighW = RateAccW - RateLowW;

  typedef struct packed {
    logic [RateHighW-1:0] sum_high;
    logic [RateHighW-1:0] carry_high;
    logic carry;
    logic [RateLowW-1:0] low;
  } rate_part_t;

  typedef struct packed {
    logic [RateAccW-1:0] sums;
    logic [RateAccW-1:0] carries;
  } carry_save_t;

  function automatic carry_save_t carry_save(logic [RateAccW-1:0] a, logic [RateAccW-1:0] b,
                                             logic [RateAccW-1:0] c);
    carry_save.sums = a ^ b ^ c;
    carry_save.carries = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  function automatic rate_part_t rate_low_half(carry_save_t value, logic carry_in);
    logic [RateLowW:0] low;
    low = {1'b0, value.sums[RateLowW-1:0]} + {1'b0, value.carries[RateLowW-1:0]} +
        (RateLowW + 1)'(carry_in);
    rate_low_half = '{
        sum_high: value.sums[RateAccW-1:RateLowW],
        carry_high: value.carries[RateAccW-1:RateLowW],
        carry: low[RateLowW],
        low: low[RateLowW-1:0]
    };
  endfunction

  function automatic logic signed [RateAccW-1:0] rate_high_half(rate_part_t part);
    logic [RateHighW-1:0] high;
    high = part.sum_high + part.carry_high + RateHighW'(part.carry);
    return $signed({high, part.low});
  endfunction

  // tau(v, G, Qd) for Qd = 32 and Qd = 42
  function automatic logic signed [FreqTermW-1:0] freq_term(logic signed [ProdW-1:0] product,
                                                            logic [GainExpW-1:0] expo);
    logic signed [FreqTermW-1:0] wide;
    wide = FreqTermW'(product) <<< FreqTermShift;
    return wide >>> expo;
  endfunction

  function automatic logic signed [RateTermW-1:0] rate_term(logic signed [ProdW-1:0] product,
                                                            logic [GainExpW-1:0] expo);
    logic signed [RateTermW-1:0] wide;
    wide = RateTermW'(product) <<< RateTermShift;
    return wide >>> expo;
  endfunction

  // Pipeline registers, stage k holds the item k cycles after its result arrived
  logic [Stages:1] valid_q;
  interval_t iv_q[Stages:1];

  // Stage 0: row read
  est_row_t row_rdata;

  // The mode and state selects are applied to the multiplier inputs as they
  // are registered, which keeps them off the product paths
  logic signed [DiscrimOutW-1:0] theta1_q, gf_in1_q, gr_in1_q, hf_in1_q, hr_in1_q, code1_q;

  always_ff @(posedge clk_i) begin
    if (discrim_valid_i) begin
      logic pll_mode;
      logic [1:0] pll_states;
      pll_mode   = (interval_i.set.mode == ModePll);
      pll_states = (interval_i.set.pll_states == 2'd0) ? 2'd1 : interval_i.set.pll_states;
      theta1_q <= pll_mode ? discrim_i.phase : 16'sd0;
      gf_in1_q <= (pll_mode && pll_states >= 2'd2) ? discrim_i.phase : 16'sd0;
      gr_in1_q <= (pll_mode && pll_states == 2'd3) ? discrim_i.phase : 16'sd0;
      hf_in1_q <= (interval_i.set.fll_states >= 2'd1) ? discrim_i.freq : 16'sd0;
      hr_in1_q <= (interval_i.set.fll_states == 2'd2) ? discrim_i.freq : 16'sd0;
      code1_q  <= discrim_i.code;
      iv_q[1]  <= interval_i;
    end
  end

  // Stage 1: gain partial products
  gain_part_t part_gf1, part_gr1, part_hf1, part_hr1, part_dp1, part_di1;

  assign part_gf1 = gain_partial(gf_in1_q, iv_q[1].set.gf.mant);
  assign part_gr1 = gain_partial(gr_in1_q, iv_q[1].set.gr.mant);
  assign part_hf1 = gain_partial(hf_in1_q, iv_q[1].set.hf.mant);
  assign part_hr1 = gain_partial(hr_in1_q, iv_q[1].set.hr.mant);
  assign part_dp1 = gain_partial(code1_q, iv_q[1].set.dp.mant);
  assign part_di1 = gain_partial(code1_q, iv_q[1].set.di.mant);

  est_row_t row2_q;
  logic signed [15:0] theta2_q;
  gain_part_t part_gf2_q, part_gr2_q, part_hf2_q, part_hr2_q, part_dp2_q, part_di2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      iv_q[2] <= iv_q[1];
      row2_q <= row_rdata;
      theta2_q <= theta1_q;
      part_gf2_q <= part_gf1;
      part_gr2_q <= part_gr1;
      part_hf2_q <= part_hf1;
      part_hr2_q <= part_hr1;
      part_dp2_q <= part_dp1;
      part_di2_q <= part_di1;
    end
  end

  // Stage 2: gain products, sample count and aiding rebase
  logic [SampleCountW-1:0] count2;
  logic signed [FreqStateW-1:0] freq_aided2;
  logic signed [RateStateW-1:0] rate_aided2;
  logic signed [CarrRateW-1:0] rate_word2, rate_word_next2;

  // Aiding turned off is rebased with the terms of the previous interval's dump,
  // kept in the row, because a dump taken after the change carries zero terms.
  // The propagation keeps the bank's total rate, so it uses the old word when
  // aiding turns on and the rebased word when it turns off.
  always_comb begin
    logic [RefIndexW-1:0] diff;
    logic turn_on, turn_off;
    diff = iv_q[2].index[RefIndexW-1:0] - row2_q.ref_index;
    count2 = (diff > RefIndexW'(MaxCount)) ? MaxCount : diff[SampleCountW-1:0];
    turn_on = iv_q[2].aid_on && !row2_q.aid_on;
    turn_off = !iv_q[2].aid_on && row2_q.aid_on;
    freq_aided2 = row2_q.freq;
    rate_aided2 = row2_q.rate;
    rate_word_next2 = row2_q.rate_word;
    if (turn_on) begin
      freq_aided2 = row2_q.freq - (FreqStateW'(iv_q[2].aid_freq) <<< 16);
      rate_aided2 = row2_q.rate - (RateStateW'(iv_q[2].aid_rate) <<< 16);
      rate_word_next2 = row2_q.rate_word - iv_q[2].aid_rate;
    end else if (turn_off) begin
      freq_aided2 = row2_q.freq + (FreqStateW'(row2_q.aid_freq) <<< 16);
      rate_aided2 = row2_q.rate + (RateStateW'(row2_q.aid_rate) <<< 16);
      rate_word_next2 = row2_q.rate_word + row2_q.aid_rate;
    end
    rate_word2 = turn_off ? rate_word_next2 : row2_q.rate_word;
  end

  est_row_t row3_q;
  logic signed [15:0] theta3_q;
  logic signed [ProdW-1:0] prod_gf3_q, prod_gr3_q, prod_hf3_q, prod_hr3_q, prod_dp3_q, prod_di3_q;
  logic [SampleCountW-1:0] count3_q;
  logic signed [CarrRateW-1:0] rate_word3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      iv_q[3] <= iv_q[2];
      row3_q <= row2_q;
      row3_q.freq <= freq_aided2;
      row3_q.rate <= rate_aided2;
      row3_q.rate_word <= rate_word2;
      row3_q.aid_on <= iv_q[2].aid_on;
      row3_q.aid_freq <= iv_q[2].aid_freq;
      row3_q.aid_rate <= iv_q[2].aid_rate;
      rate_word3_q <= rate_word_next2;
      theta3_q <= theta2_q;
      prod_gf3_q <= gain_combine(part_gf2_q);
      prod_gr3_q <= gain_combine(part_gr2_q);
      prod_hf3_q <= gain_combine(part_hf2_q);
      prod_hr3_q <= gain_combine(part_hr2_q);
      prod_dp3_q <= gain_combine(part_dp2_q);
      prod_di3_q <= gain_combine(part_di2_q);
      count3_q <= count2;
    end
  end

  // Stage 3: term shifts, rate-by-count partial products and carry-save sums,
  // and the leading one of the sample count
  logic signed [FreqTermW-1:0] tf3, uf3, dp3, di3;
  logic [LeadW-1:0] lead3;

  always_comb begin
    lead3 = '0;
    for (int unsigned k = 0; k < SampleCountW; k++) if (count3_q[k]) lead3 = LeadW'(k);
  end
  logic signed [RateTermW-1:0] tr3, ur3;
  carry_save_t rate_csa3, delta_csa3;
  logic [RateLowPartW-1:0] rate_low_part3[CountParts];
  logic signed [RateHighPartW-1:0] rate_high_part3[CountParts];

  always_comb begin
    logic signed [16:0] high_s;
    logic [15:0] low_u;
    logic [7:0] count_byte;
    tf3 = freq_term(prod_gf3_q, iv_q[3].set.gf.expo);
    uf3 = freq_term(prod_hf3_q, iv_q[3].set.hf.expo);
    dp3 = freq_term(prod_dp3_q, iv_q[3].set.dp.expo);
    di3 = freq_term(prod_di3_q, iv_q[3].set.di.expo);
    tr3 = rate_term(prod_gr3_q, iv_q[3].set.gr.expo);
    ur3 = rate_term(prod_hr3_q, iv_q[3].set.hr.expo);
    rate_csa3 = carry_save($unsigned(RateAccW'(row3_q.rate)), $unsigned(RateAccW'(tr3)),
                           $unsigned(RateAccW'(ur3)));
    delta_csa3 = carry_save($unsigned(RateAccW'(tf3)), $unsigned(RateAccW'(uf3)),
                            ~$unsigned(RateAccW'(row3_q.prop)));
    high_s = 17'($signed(row3_q.rate_word[CarrRateW-1:16]));
    low_u = row3_q.rate_word[15:0];
    for (int unsigned k = 0; k < CountParts; k++) begin
      count_byte = count3_q[8*k+:8];
      rate_low_part3[k] = RateLowPartW'(low_u) * RateLowPartW'(count_byte);
      rate_high_part3[k] = RateHighPartW'(high_s) * RateHighPartW'($signed({1'b0, count_byte}));
    end
  end

  est_row_t row4_q;
  logic signed [15:0] theta4_q;
  logic signed [FreqTermW-1:0] tf4_q, uf4_q, dp4_q, di4_q;
  carry_save_t rate_csa4_q, delta_csa4_q;
  logic [RateLowPartW-1:0] rate_low_part4_q[CountParts];
  logic signed [RateHighPartW-1:0] rate_high_part4_q[CountParts];
  logic [LeadW-1:0] lead4_q;
  logic [SampleCountW-1:0] mant4_q;
  logic count_zero4_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      iv_q[4] <= iv_q[3];
      row4_q <= row3_q;
      row4_q.rate_word <= rate_word3_q;
      theta4_q <= theta3_q;
      tf4_q <= tf3;
      uf4_q <= uf3;
      dp4_q <= dp3;
      di4_q <= di3;
      rate_csa4_q <= rate_csa3;
      delta_csa4_q <= delta_csa3;
      rate_low_part4_q <= rate_low_part3;
      rate_high_part4_q <= rate_high_part3;
      lead4_q <= lead3;
      mant4_q <= count3_q << (LeadW'(SampleCountW - 1) - lead3);
      count_zero4_q <= (count3_q == '0);
    end
  end

  // Stage 4: term sums, rate-by-count products, code sum and the lower halves
  // of the rate state and of the proportional difference
  logic signed [DeltaW-1:0] delta4;
  rate_part_t rate_part4, delta_part4;
  logic signed [16+SampleCountW:0] rate_high4;
  logic [16+SampleCountW-1:0] rate_low4;
  logic signed [FreqStateW+1:0] code_sum4;

  always_comb begin
    delta4 = DeltaW'(tf4_q) + DeltaW'(uf4_q);
    rate_part4 = rate_low_half(rate_csa4_q, 1'b0);
    delta_part4 = rate_low_half(delta_csa4_q, 1'b1);
    rate_low4 = '0;
    rate_high4 = '0;
    for (int unsigned k = 0; k < CountParts; k++) begin
      rate_low4  = rate_low4 + ((16 + SampleCountW)'(rate_low_part4_q[k]) << (8 * k));
      rate_high4 = rate_high4 + ((17 + SampleCountW)'(rate_high_part4_q[k]) <<< (8 * k));
    end
    code_sum4 = (FreqStateW + 2)'(row4_q.code) + (FreqStateW + 2)'(di4_q);
  end

  est_row_t row5_q;
  logic signed [15:0] theta5_q;
  logic signed [DeltaW-1:0] delta5_q;
  rate_part_t rate_part5_q, delta_part5_q;
  logic signed [FreqStateW+1:0] code_sum5_q;
  logic signed [16+SampleCountW:0] rate_high5_q;
  logic [16+SampleCountW-1:0] rate_low5_q;
  logic signed [FreqTermW-1:0] dp5_q;
  logic [SeedW-1:0] seed5_q;
  logic [SampleCountW-1:0] mant5_q;
  logic [LeadW-1:0] lead5_q;
  logic count_zero5_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      seed5_q <= SeedTable[mant4_q[SampleCountW-2-:8]];
      mant5_q <= mant4_q;
      lead5_q <= lead4_q;
      count_zero5_q <= count_zero4_q;
      iv_q[5] <= iv_q[4];
      row5_q <= row4_q;
      theta5_q <= theta4_q;
      delta5_q <= delta4;
      rate_part5_q <= rate_part4;
      delta_part5_q <= delta_part4;
      code_sum5_q <= code_sum4;
      rate_high5_q <= rate_high4;
      rate_low5_q <= rate_low4;
      dp5_q <= dp4_q;
    end
  end

  // Stage 5: rate and code states, rate-by-count sum
  logic signed [RateProdW:0] rate_count5;
  logic signed [RateStateW-1:0] rate_new5;
  logic signed [CodeStateW-1:0] code_new5;
  logic signed [DeltaW:0] delta_prop5;

  always_comb begin
    rate_count5 = ((RateProdW + 1)'(rate_high5_q) <<< 16) +
        (RateProdW + 1)'($signed({1'b0, rate_low5_q}));
    rate_new5 = sat48(rate_high_half(rate_part5_q));
    code_new5 = sat64((FreqStateW + 3)'(code_sum5_q));
    delta_prop5 = (DeltaW + 1)'(rate_high_half(delta_part5_q));
  end

  est_row_t row6_q;
  logic signed [15:0] theta6_q;
  logic signed [DeltaW-1:0] delta6_q;
  logic [ProductW-1:0] product6_q;
  logic [SeedW-1:0] seed6_q;
  logic [LeadW-1:0] lead6_q;
  logic count_zero6_q;
  logic signed [RateProdW:0] rate_count6_q;
  logic signed [DeltaW:0] delta_prop6_q;
  logic signed [FreqTermW-1:0] dp6_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      iv_q[6] <= iv_q[5];
      row6_q <= row5_q;
      row6_q.rate <= iv_q[5].set.enable ? rate_new5 : row5_q.rate;
      row6_q.code <= iv_q[5].set.enable ? code_new5 : row5_q.code;
      theta6_q <= theta5_q;
      delta6_q <= delta5_q;
      rate_count6_q <= rate_count5;
      delta_prop6_q <= delta_prop5;
      dp6_q <= dp5_q;
      product6_q <= ProductW'(mant5_q) * ProductW'(seed5_q);
      seed6_q <= seed5_q;
      lead6_q <= lead5_q;
      count_zero6_q <= count_zero5_q;
    end
  end

  // Newton step. M x0 is within 2^-9 of one, so 2 - M x0 keeps its low bits
  // and the refined 1/M is within 2^-17.
  logic [RecipW-1:0] recip6;

  always_comb begin
    logic [ErrorW-1:0] error;
    // The top bit is clear and the low bits are below the table's precision
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SeedW+ErrorW-1:0] refined;
    /* verilator lint_on UNUSEDSIGNAL */
    // 2 - M x0 in units of 2^-24, the 2 wrapping out of the width
    error = ErrorW'(1'b0) - ErrorW'(product6_q >> (SeedW - 1));
    refined = (SeedW + ErrorW)'(seed6_q) * (SeedW + ErrorW)'(error);
    recip6 = refined[SeedW+ErrorW-2-:RecipW];
  end

  // Stage 6: propagation and the 80-sample phase
  logic signed [FreqStateW-1:0] freq_minus6;
  logic signed [PhaseTermW-1:0] phase_term6;

  always_comb begin
    logic signed [DeltaW+7:0] times80;
    // Only the low bits of the shifted product carry information
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [DeltaW+7:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    freq_minus6 = sat64((FreqStateW + 3)'(row6_q.freq) + ((FreqStateW + 3)'(rate_count6_q) <<< 6));
    times80 = ((DeltaW + 8)'(delta_prop6_q) <<< 6) + ((DeltaW + 8)'(delta_prop6_q) <<< 4);
    shifted = times80 >>> 48;
    phase_term6 = $signed(shifted[PhaseTermW-1:0]);
  end

  est_row_t row7_q;
  logic signed [15:0] theta7_q;
  logic signed [DeltaW-1:0] delta7_q;
  logic [RecipW-1:0] recip7_q;
  logic [LeadW-1:0] lead7_q;
  logic count_zero7_q;
  logic signed [FreqStateW-1:0] freq_minus7_q;
  logic signed [PhaseTermW-1:0] phase_term7_q;
  logic signed [FreqTermW-1:0] dp7_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      iv_q[7] <= iv_q[6];
      row7_q <= row6_q;
      theta7_q <= theta6_q;
      delta7_q <= delta6_q;
      recip7_q <= recip6;
      lead7_q <= lead6_q;
      count_zero7_q <= count_zero6_q;
      freq_minus7_q <= freq_minus6;
      phase_term7_q <= phase_term6;
      dp7_q <= dp6_q;
    end
  end

  // Stage 7: frequency state and the phase error at the apply sample
  logic signed [FreqStateW-1:0] freq_plus7;
  logic signed [15:0] eps7;

  assign freq_plus7 = sat64((FreqStateW + 3)'(freq_minus7_q) + (FreqStateW + 3)'(delta7_q));

  // The waiting step is taken here and added in the next stage. Only an
  // update that will be sent, of the running generation, takes it.
  logic take7;

  assign step_chan_o = iv_q[7].chan[AddrW-1:0];
  assign take7 = valid_q[7] && iv_q[7].set.enable && step_wait_i && running_i[iv_q[7].chan[AddrW-1:0]] &&
      (gen_i[iv_q[7].chan[AddrW-1:0]] == iv_q[7].gen);
  assign step_take_o = take7;
  assign eps7 = sat16((PhaseTermW + 1)'(theta7_q) + (PhaseTermW + 1)'(phase_term7_q));

  est_row_t row8_q;
  logic signed [15:0] eps8_q;
  logic signed [FreqStateW-1:0] freq_plus8_q, freq_minus8_q;
  logic [StepW-1:0] step8_q;
  logic take8_q, down8_q;
  logic signed [FreqTermW-1:0] dp8_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      iv_q[8] <= iv_q[7];
      row8_q <= row7_q;
      eps8_q <= eps7;
      freq_plus8_q <= freq_plus7;
      step8_q <= count_zero7_q ? '0 : StepW'(recip7_q) << (6'd39 - 6'(lead7_q));
      take8_q <= take7;
      down8_q <= step_down_i;
      freq_minus8_q <= freq_minus7_q;
      dp8_q <= dp7_q;
    end
  end

  // Stage 8: proportional partial products
  gain_part_t part_gc8;

  assign part_gc8 = gain_partial(eps8_q, iv_q[8].set.gc.mant);

  // The code word is final from stage 5, so its update sum is formed here
  // and in the next stage, lower half first. The update word drops the 16
  // low fraction bits.
  localparam int unsigned CodeLowW = 33;
  localparam int unsigned CodeHighW = WideW - CodeLowW;

  logic [CodeLowW:0] code_low8;

  assign code_low8 = {1'b0, row8_q.code[CodeLowW-1:0]} + {1'b0, dp8_q[CodeLowW-1:0]};

  est_row_t   row9_q;
  gain_part_t part_gc9_q;
  logic signed [FreqStateW-1:0] freq_plus9_q, freq_minus9_q;
  logic [CodeLowW-17:0] code_low9_q;
  logic code_carry9_q;
  logic [CodeHighW-1:0] code_high9_q, dp_high9_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      iv_q[9] <= iv_q[8];
      row9_q <= row8_q;
      part_gc9_q <= part_gc8;
      if (!take8_q) freq_plus9_q <= freq_plus8_q;
      else if (down8_q) freq_plus9_q <= sat64((FreqStateW + 3)'(freq_plus8_q) - (FreqStateW + 3)'($signed({1'b0, step8_q})));
      else freq_plus9_q <= sat64((FreqStateW + 3)'(freq_plus8_q) + (FreqStateW + 3)'($signed({1'b0, step8_q})));
      freq_minus9_q <= freq_minus8_q;
      code_low9_q <= code_low8[CodeLowW-1:16];
      code_carry9_q <= code_low8[CodeLowW];
      code_high9_q <= $unsigned(CodeHighW'($signed(row8_q.code[FreqStateW-1:CodeLowW])));
      dp_high9_q <= $unsigned(CodeHighW'($signed(dp8_q[FreqTermW-1:CodeLowW])));
    end
  end

  // Stage 9: proportional product and term, upper half of the code sum
  logic signed [WideW-17:0] code_sum9;

  assign code_sum9 = $signed({code_high9_q + dp_high9_q + CodeHighW'(code_carry9_q), code_low9_q});

  // The product is summed with the prefix adder, since the term shift and
  // the saturation follow in the same cycle.
  logic signed [ProdW-1:0] prod_gc9;
  logic [ProdW-1:0] gc_low9, gc_high9;

  assign gc_low9 = $unsigned(ProdW'(part_gc9_q.low));
  assign gc_high9 = $unsigned(ProdW'(part_gc9_q.high)) << 8;
  assign prod_gc9 = $signed(
      ProdW'(lgn_discrim_pkg::fast_add(
          lgn_discrim_pkg::FastAddW'(gc_low9), lgn_discrim_pkg::FastAddW'(gc_high9), 1'b0
      ))
  );

  logic signed [PropW-1:0] prop9;

  always_comb begin
    logic signed [FreqTermW-1:0] term;
    logic signed [FreqTermW-1:0] max_v, min_v;
    term  = freq_term(prod_gc9, iv_q[9].set.gc.expo);
    max_v = FreqTermW'({1'b0, {(PropW - 1) {1'b1}}});
    min_v = -max_v - 1;
    if (iv_q[9].set.mode != ModePll) prop9 = '0;
    else if (term > max_v) prop9 = $signed(max_v[PropW-1:0]);
    else if (term < min_v) prop9 = $signed(min_v[PropW-1:0]);
    else prop9 = $signed(term[PropW-1:0]);
  end

  est_row_t row10_q;
  logic signed [FreqStateW-1:0] freq_plus10_q, freq_minus10_q;
  logic signed [ PropW-1:0] prop10_q;
  logic signed [WideW-17:0] code_sum10_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      iv_q[10] <= iv_q[9];
      row10_q <= row9_q;
      prop10_q <= prop9;
      freq_plus10_q <= freq_plus9_q;
      freq_minus10_q <= freq_minus9_q;
      code_sum10_q <= code_sum9;
    end
  end

  // Stage 10: NCO words before saturation, next row
  // The update words drop the 16 low fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WideW-1:0] carr_sum10;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [CarrRateW-1:0] rate_word10;
  est_row_t row11_d;

  always_comb begin
    logic signed [RateStateW-17:0] rate_shifted;
    carr_sum10 = WideW'(freq_plus10_q) + WideW'(prop10_q);
    rate_shifted = $signed(row10_q.rate[RateStateW-1:16]);
    rate_word10 = rate_shifted;
    row11_d = row10_q;
    row11_d.gen = iv_q[10].gen;
    row11_d.ref_index = iv_q[10].index[RefIndexW-1:0];
    if (iv_q[10].set.enable) begin
      row11_d.freq = freq_plus10_q;
      row11_d.prop = prop10_q;
      row11_d.rate_word = rate_word10;
    end else begin
      row11_d.freq = freq_minus10_q;
    end
  end

  est_row_t row11_q;
  logic signed [WideW-17:0] carr_sum11_q, code_sum11_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[10]) begin
      iv_q[11] <= iv_q[10];
      row11_q <= row11_d;
      carr_sum11_q <= $signed(carr_sum10[WideW-1:16]);
      code_sum11_q <= code_sum10_q;
    end
  end

  // Stage 11: row write and update
  logic current11, write11;

  assign current11 = valid_q[11] && running_i[iv_q[11].chan[AddrW-1:0]] && (gen_i[iv_q[11].chan[AddrW-1:0]] == iv_q[11].gen);
  assign write11 = current11;

  logic signed [CarrFreqW-1:0] carr_freq11;
  logic [CodeFreqW-1:0] code_freq11;

  always_comb begin
    logic signed [WideW-17:0] carr_shifted, code_shifted;
    logic signed [WideW-17:0] carr_max, carr_min;
    carr_shifted = carr_sum11_q;
    code_shifted = code_sum11_q;
    carr_max = (WideW - 16)'({1'b0, {(CarrFreqW - 1) {1'b1}}});
    carr_min = -carr_max - 1;
    if (carr_shifted > carr_max) carr_freq11 = $signed(carr_max[CarrFreqW-1:0]);
    else if (carr_shifted < carr_min) carr_freq11 = $signed(carr_min[CarrFreqW-1:0]);
    else carr_freq11 = $signed(carr_shifted[CarrFreqW-1:0]);
    if (code_shifted < 0) code_freq11 = '0;
    else if (code_shifted > $signed({1'b0, MaxCode})) code_freq11 = MaxCode;
    else code_freq11 = code_shifted[CodeFreqW-1:0];
  end

  logic update_valid_q;
  nco_update_t update_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
      update_q <= '0;
    end else begin
      update_valid_q <= current11 && iv_q[11].set.enable;
      if (current11 && iv_q[11].set.enable) begin
        update_q <= '{
            chan: iv_q[11].chan,
            gen: iv_q[11].gen,
            apply_index: iv_q[11].index + sample_index_t'(UpdateDelaySamples),
            carr_freq: carr_freq11,
            carr_rate: row11_q.rate_word,
            code_freq: code_freq11,
            aid_on: iv_q[11].aid_on,
            data_corr: data_corr_i,
            pilot_corr: pilot_corr_i
        };
      end
    end
  end

  // Waiting secondary corrections go out with the update
  assign corr_take_o = current11 && iv_q[11].set.enable;
  assign corr_chan_o = iv_q[11].chan[AddrW-1:0];

  assign update_valid_o = update_valid_q;
  assign update_o = update_q;

  // RAM port: pipeline reads and writes first, start values in free cycles
  logic ram_req, ram_we;
  logic [AddrW-1:0] ram_addr;
  est_row_t ram_wdata;

  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = interval_i.chan[AddrW-1:0];
    ram_wdata = row11_q;
    init_ready_o = 1'b0;
    if (discrim_valid_i) begin
      ram_req = 1'b1;
    end else if (write11) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = iv_q[11].chan[AddrW-1:0];
    end else if (init_valid_i) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = init_i.chan[AddrW-1:0];
      ram_wdata = init_i.row;
      init_ready_o = 1'b1;
    end
  end

  lgn_ram_sp #(
      .Depth(NumChannels),
      .Width($bits(est_row_t))
  ) u_rows (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(row_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[Stages-1:1], discrim_valid_i};
  end

  // Assertions
  for (genvar k = 1; k < Stages; k++) begin : g_no_overlap
    `LGN_ASSERT(a_no_rmw_overlap,
                discrim_valid_i |-> !(valid_q[k] && iv_q[k].chan == interval_i.chan))
  end
  `LGN_ASSERT_NEVER(a_read_write_clash, discrim_valid_i && write11)
  `LGN_ASSERT(a_input_rate, discrim_valid_i |-> valid_q[3:1] == '0)
  gen_t gen1;

  assign gen1 = iv_q[1].gen;

  `LGN_ASSERT(a_gen_carried, valid_q[Stages] |-> iv_q[Stages].gen == $past(gen1, Stages - 1))
  `LGN_ASSERT(a_row_known, valid_q[2] |-> !$isunknown(row2_q))
  `LGN_ASSERT(a_update_known, update_valid_o |-> !$isunknown(update_o))
  `LGN_ASSERT_KNOWN(a_valid_known, update_valid_o)

endmodule
