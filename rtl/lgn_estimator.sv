// Loop estimator of the loop engine.
// Each discriminator result reads the channel's estimator row, propagates the
// frequency at the NCO's own rate over the samples since the last update,
// adds the PLL, FLL and DLL terms in physical units and writes the row back
// ten cycles later. The update leaves one cycle after the write. Start values
// are written into the free cycles of the single RAM port.
`include "lgn_assert.svh"

module lgn_estimator
  import lgn_pkg::*;
  import lgn_track_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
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

    input gen_t [NumChannels-1:0] gen_i,
    input logic [NumChannels-1:0] running_i,

    output logic        update_valid_o,
    output nco_update_t update_o
);

  localparam int unsigned Stages = 10;
  localparam int unsigned ProdW = 32;
  localparam int unsigned FreqTermW = FreqStateW;
  localparam int unsigned RateTermW = RateStateW + 27;
  localparam int unsigned DeltaW = FreqStateW + 1;
  localparam int unsigned RateProdW = CarrRateW + SampleCountW;
  localparam int unsigned PhaseTermW = 25;
  localparam int unsigned WideW = FreqStateW + 1;

  localparam logic [SampleCountW-1:0] MaxCount = '1;
  localparam logic [CodeFreqW-1:0] MaxCode = '1;

  // Saturation helpers
  function automatic logic signed [FreqStateW-1:0] sat64(logic signed [FreqStateW+1:0] value);
    logic signed [FreqStateW+1:0] max_v, min_v;
    max_v = (FreqStateW + 2)'({1'b0, {(FreqStateW - 1) {1'b1}}});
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

  function automatic logic signed [ProdW-1:0] gain_product(logic signed [15:0] value,
                                                           logic [GainMantW-1:0] mant);
    logic signed [GainMantW:0] mant_s;
    logic signed [  ProdW-1:0] product;
    mant_s  = $signed({1'b0, mant});
    product = ProdW'(value) * ProdW'(mant_s);
    return product;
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

  logic signed [DiscrimOutW-1:0] phase1_q, freq1_q, code1_q;

  always_ff @(posedge clk_i) begin
    if (discrim_valid_i) begin
      phase1_q <= discrim_i.phase;
      freq1_q  <= discrim_i.freq;
      code1_q  <= discrim_i.code;
      iv_q[1]  <= interval_i;
    end
  end

  // Stage 1: gain products
  logic signed [15:0] theta1;
  logic [1:0] pll_states1;
  logic pll_mode1;
  logic signed [ProdW-1:0] prod_gf1, prod_gr1, prod_hf1, prod_hr1, prod_dp1, prod_di1;

  always_comb begin
    pll_mode1 = (iv_q[1].set.mode == ModePll);
    pll_states1 = (iv_q[1].set.pll_states == 2'd0) ? 2'd1 : iv_q[1].set.pll_states;
    theta1 = pll_mode1 ? phase1_q : 16'sd0;
    prod_gf1 = (pll_mode1 && pll_states1 >= 2'd2) ? gain_product(theta1, iv_q[1].set.gf.mant) :
        32'sd0;
    prod_gr1 = (pll_mode1 && pll_states1 == 2'd3) ? gain_product(theta1, iv_q[1].set.gr.mant) :
        32'sd0;
    prod_hf1 = (iv_q[1].set.fll_states >= 2'd1) ? gain_product(freq1_q, iv_q[1].set.hf.mant) :
        32'sd0;
    prod_hr1 = (iv_q[1].set.fll_states == 2'd2) ? gain_product(freq1_q, iv_q[1].set.hr.mant) :
        32'sd0;
    prod_dp1 = gain_product(code1_q, iv_q[1].set.dp.mant);
    prod_di1 = gain_product(code1_q, iv_q[1].set.di.mant);
  end

  est_row_t row2_q;
  logic signed [15:0] theta2_q;
  logic signed [ProdW-1:0] prod_gf2_q, prod_gr2_q, prod_hf2_q, prod_hr2_q, prod_dp2_q, prod_di2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      iv_q[2] <= iv_q[1];
      row2_q <= row_rdata;
      theta2_q <= theta1;
      prod_gf2_q <= prod_gf1;
      prod_gr2_q <= prod_gr1;
      prod_hf2_q <= prod_hf1;
      prod_hr2_q <= prod_hr1;
      prod_dp2_q <= prod_dp1;
      prod_di2_q <= prod_di1;
    end
  end

  // Stage 2: term shifts, sample count and aiding rebase
  logic signed [FreqTermW-1:0] tf2, uf2, dp2, di2;
  logic signed [RateTermW-1:0] tr2, ur2;
  logic [SampleCountW-1:0] count2;
  logic signed [FreqStateW-1:0] freq_aided2;

  always_comb begin
    logic [RefIndexW-1:0] diff;
    logic signed [FreqStateW-1:0] aid_wide;
    tf2 = freq_term(prod_gf2_q, iv_q[2].set.gf.expo);
    uf2 = freq_term(prod_hf2_q, iv_q[2].set.hf.expo);
    dp2 = freq_term(prod_dp2_q, iv_q[2].set.dp.expo);
    di2 = freq_term(prod_di2_q, iv_q[2].set.di.expo);
    tr2 = rate_term(prod_gr2_q, iv_q[2].set.gr.expo);
    ur2 = rate_term(prod_hr2_q, iv_q[2].set.hr.expo);
    diff = iv_q[2].index[RefIndexW-1:0] - row2_q.ref_index;
    count2 = (diff > RefIndexW'(MaxCount)) ? MaxCount : diff[SampleCountW-1:0];
    aid_wide = FreqStateW'(iv_q[2].aid_freq) <<< 16;
    freq_aided2 = row2_q.freq;
    if (iv_q[2].aid_on != row2_q.aid_on) begin
      freq_aided2 = iv_q[2].aid_on ? row2_q.freq - aid_wide : row2_q.freq + aid_wide;
    end
  end

  est_row_t row3_q;
  logic signed [15:0] theta3_q;
  logic signed [FreqTermW-1:0] tf3_q, uf3_q, dp3_q, di3_q;
  logic signed [RateTermW-1:0] tr3_q, ur3_q;
  logic [SampleCountW-1:0] count3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      iv_q[3] <= iv_q[2];
      row3_q <= row2_q;
      row3_q.freq <= freq_aided2;
      row3_q.aid_on <= iv_q[2].aid_on;
      theta3_q <= theta2_q;
      tf3_q <= tf2;
      uf3_q <= uf2;
      dp3_q <= dp2;
      di3_q <= di2;
      tr3_q <= tr2;
      ur3_q <= ur2;
      count3_q <= count2;
    end
  end

  // Stage 3: term sums and the rate-by-count partial products
  logic signed [DeltaW-1:0] delta3;
  logic signed [RateTermW:0] rate_sum3;
  logic signed [16+SampleCountW:0] rate_high3;
  logic [16+SampleCountW-1:0] rate_low3;

  always_comb begin
    logic signed [16:0] high_s;
    logic [15:0] low_u;
    delta3 = DeltaW'(tf3_q) + DeltaW'(uf3_q);
    rate_sum3 = (RateTermW + 1)'(tr3_q) + (RateTermW + 1)'(ur3_q);
    high_s = 17'($signed(row3_q.rate_word[CarrRateW-1:16]));
    low_u = row3_q.rate_word[15:0];
    rate_high3 = (17 + SampleCountW)'(high_s) * (17 + SampleCountW)'($signed({1'b0, count3_q}));
    rate_low3 = (16 + SampleCountW)'(low_u) * (16 + SampleCountW)'(count3_q);
  end

  est_row_t row4_q;
  logic signed [15:0] theta4_q;
  logic signed [DeltaW-1:0] delta4_q;
  logic signed [RateTermW:0] rate_sum4_q;
  logic signed [16+SampleCountW:0] rate_high4_q;
  logic [16+SampleCountW-1:0] rate_low4_q;
  logic signed [FreqTermW-1:0] dp4_q, di4_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      iv_q[4] <= iv_q[3];
      row4_q <= row3_q;
      theta4_q <= theta3_q;
      delta4_q <= delta3;
      rate_sum4_q <= rate_sum3;
      rate_high4_q <= rate_high3;
      rate_low4_q <= rate_low3;
      dp4_q <= dp3_q;
      di4_q <= di3_q;
    end
  end

  // Stage 4: rate and code states, rate-by-count sum
  logic signed [RateProdW:0] rate_count4;
  logic signed [RateStateW-1:0] rate_new4;
  logic signed [CodeStateW-1:0] code_new4;
  logic signed [DeltaW:0] delta_prop4;

  always_comb begin
    rate_count4 = ((RateProdW + 1)'(rate_high4_q) <<< 16) +
        (RateProdW + 1)'($signed({1'b0, rate_low4_q}));
    rate_new4 = sat48((RateTermW + 2)'(row4_q.rate) + (RateTermW + 2)'(rate_sum4_q));
    code_new4 = sat64((FreqStateW + 2)'(row4_q.code) + (FreqStateW + 2)'(di4_q));
    delta_prop4 = (DeltaW + 1)'(delta4_q) - (DeltaW + 1)'(row4_q.prop);
  end

  est_row_t row5_q;
  logic signed [15:0] theta5_q;
  logic signed [DeltaW-1:0] delta5_q;
  logic signed [RateProdW:0] rate_count5_q;
  logic signed [DeltaW:0] delta_prop5_q;
  logic signed [FreqTermW-1:0] dp5_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      iv_q[5] <= iv_q[4];
      row5_q <= row4_q;
      row5_q.rate <= iv_q[4].set.enable ? rate_new4 : row4_q.rate;
      row5_q.code <= iv_q[4].set.enable ? code_new4 : row4_q.code;
      theta5_q <= theta4_q;
      delta5_q <= delta4_q;
      rate_count5_q <= rate_count4;
      delta_prop5_q <= delta_prop4;
      dp5_q <= dp4_q;
    end
  end

  // Stage 5: propagation and the 80-sample phase
  logic signed [FreqStateW-1:0] freq_minus5;
  logic signed [PhaseTermW-1:0] phase_term5;

  always_comb begin
    logic signed [DeltaW+7:0] times80;
    // Only the low bits of the shifted product carry information
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [DeltaW+7:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    freq_minus5 = sat64((FreqStateW + 2)'(row5_q.freq) + ((FreqStateW + 2)'(rate_count5_q) <<< 6));
    times80 = ((DeltaW + 8)'(delta_prop5_q) <<< 6) + ((DeltaW + 8)'(delta_prop5_q) <<< 4);
    shifted = times80 >>> 48;
    phase_term5 = $signed(shifted[PhaseTermW-1:0]);
  end

  est_row_t row6_q;
  logic signed [15:0] theta6_q;
  logic signed [DeltaW-1:0] delta6_q;
  logic signed [FreqStateW-1:0] freq_minus6_q;
  logic signed [PhaseTermW-1:0] phase_term6_q;
  logic signed [FreqTermW-1:0] dp6_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      iv_q[6] <= iv_q[5];
      row6_q <= row5_q;
      theta6_q <= theta5_q;
      delta6_q <= delta5_q;
      freq_minus6_q <= freq_minus5;
      phase_term6_q <= phase_term5;
      dp6_q <= dp5_q;
    end
  end

  // Stage 6: frequency state and the phase error at the apply sample
  logic signed [FreqStateW-1:0] freq_plus6;
  logic signed [15:0] eps6;

  assign freq_plus6 = sat64((FreqStateW + 2)'(freq_minus6_q) + (FreqStateW + 2)'(delta6_q));
  assign eps6 = sat16((PhaseTermW + 1)'(theta6_q) + (PhaseTermW + 1)'(phase_term6_q));

  est_row_t row7_q;
  logic signed [15:0] eps7_q;
  logic signed [FreqStateW-1:0] freq_plus7_q, freq_minus7_q;
  logic signed [FreqTermW-1:0] dp7_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      iv_q[7] <= iv_q[6];
      row7_q <= row6_q;
      eps7_q <= eps6;
      freq_plus7_q <= freq_plus6;
      freq_minus7_q <= freq_minus6_q;
      dp7_q <= dp6_q;
    end
  end

  // Stage 7: proportional product
  logic signed [ProdW-1:0] prod_gc7;

  assign prod_gc7 = gain_product(eps7_q, iv_q[7].set.gc.mant);

  est_row_t row8_q;
  logic signed [ProdW-1:0] prod_gc8_q;
  logic signed [FreqStateW-1:0] freq_plus8_q, freq_minus8_q;
  logic signed [FreqTermW-1:0] dp8_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      iv_q[8] <= iv_q[7];
      row8_q <= row7_q;
      prod_gc8_q <= prod_gc7;
      freq_plus8_q <= freq_plus7_q;
      freq_minus8_q <= freq_minus7_q;
      dp8_q <= dp7_q;
    end
  end

  // Stage 8: proportional term
  logic signed [PropW-1:0] prop8;

  always_comb begin
    logic signed [FreqTermW-1:0] term;
    logic signed [FreqTermW-1:0] max_v, min_v;
    term  = freq_term(prod_gc8_q, iv_q[8].set.gc.expo);
    max_v = FreqTermW'({1'b0, {(PropW - 1) {1'b1}}});
    min_v = -max_v - 1;
    if (iv_q[8].set.mode != ModePll) prop8 = '0;
    else if (term > max_v) prop8 = $signed(max_v[PropW-1:0]);
    else if (term < min_v) prop8 = $signed(min_v[PropW-1:0]);
    else prop8 = $signed(term[PropW-1:0]);
  end

  est_row_t row9_q;
  logic signed [FreqStateW-1:0] freq_plus9_q, freq_minus9_q;
  logic signed [PropW-1:0] prop9_q;
  logic signed [FreqTermW-1:0] dp9_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      iv_q[9] <= iv_q[8];
      row9_q <= row8_q;
      prop9_q <= prop8;
      freq_plus9_q <= freq_plus8_q;
      freq_minus9_q <= freq_minus8_q;
      dp9_q <= dp8_q;
    end
  end

  // Stage 9: NCO words before saturation, next row
  // The update words drop the 16 low fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WideW-1:0] carr_sum9, code_sum9;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [CarrRateW-1:0] rate_word9;
  est_row_t row10_d;

  always_comb begin
    logic signed [RateStateW-17:0] rate_shifted;
    carr_sum9 = WideW'(freq_plus9_q) + WideW'(prop9_q);
    code_sum9 = WideW'(row9_q.code) + WideW'(dp9_q);
    rate_shifted = $signed(row9_q.rate[RateStateW-1:16]);
    rate_word9 = rate_shifted;
    row10_d = row9_q;
    row10_d.gen = iv_q[9].gen;
    row10_d.ref_index = iv_q[9].index[RefIndexW-1:0];
    if (iv_q[9].set.enable) begin
      row10_d.freq = freq_plus9_q;
      row10_d.prop = prop9_q;
      row10_d.rate_word = rate_word9;
    end else begin
      row10_d.freq = freq_minus9_q;
    end
  end

  est_row_t row10_q;
  logic signed [WideW-17:0] carr_sum10_q, code_sum10_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      iv_q[10] <= iv_q[9];
      row10_q <= row10_d;
      carr_sum10_q <= $signed(carr_sum9[WideW-1:16]);
      code_sum10_q <= $signed(code_sum9[WideW-1:16]);
    end
  end

  // Stage 10: row write and update
  logic current10, write10;

  assign current10 = valid_q[10] && running_i[iv_q[10].chan[AddrW-1:0]] && (gen_i[iv_q[10].chan[AddrW-1:0]] == iv_q[10].gen);
  assign write10 = current10;

  logic signed [CarrFreqW-1:0] carr_freq10;
  logic [CodeFreqW-1:0] code_freq10;

  always_comb begin
    logic signed [WideW-17:0] carr_shifted, code_shifted;
    logic signed [WideW-17:0] carr_max, carr_min;
    carr_shifted = carr_sum10_q;
    code_shifted = code_sum10_q;
    carr_max = (WideW - 16)'({1'b0, {(CarrFreqW - 1) {1'b1}}});
    carr_min = -carr_max - 1;
    if (carr_shifted > carr_max) carr_freq10 = $signed(carr_max[CarrFreqW-1:0]);
    else if (carr_shifted < carr_min) carr_freq10 = $signed(carr_min[CarrFreqW-1:0]);
    else carr_freq10 = $signed(carr_shifted[CarrFreqW-1:0]);
    if (code_shifted < 0) code_freq10 = '0;
    else if (code_shifted > $signed({1'b0, MaxCode})) code_freq10 = MaxCode;
    else code_freq10 = code_shifted[CodeFreqW-1:0];
  end

  logic update_valid_q;
  nco_update_t update_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
      update_q <= '0;
    end else begin
      update_valid_q <= current10 && iv_q[10].set.enable;
      if (current10 && iv_q[10].set.enable) begin
        update_q <= '{
            chan: iv_q[10].chan,
            gen: iv_q[10].gen,
            apply_index: iv_q[10].index + sample_index_t'(UpdateDelaySamples),
            carr_freq: carr_freq10,
            carr_rate: row10_q.rate_word,
            code_freq: code_freq10,
            aid_on: iv_q[10].aid_on,
            data_corr: '0,
            pilot_corr: '0
        };
      end
    end
  end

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
    ram_wdata = row10_q;
    init_ready_o = 1'b0;
    if (discrim_valid_i) begin
      ram_req = 1'b1;
    end else if (write10) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = iv_q[10].chan[AddrW-1:0];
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
  `LGN_ASSERT_NEVER(a_read_write_clash, discrim_valid_i && write10)
  `LGN_ASSERT(a_input_rate, discrim_valid_i |-> valid_q[3:1] == '0)
  gen_t gen1;

  assign gen1 = iv_q[1].gen;

  `LGN_ASSERT(a_gen_carried, valid_q[10] |-> iv_q[10].gen == $past(gen1, 9))
  `LGN_ASSERT(a_row_known, valid_q[2] |-> !$isunknown(row2_q))
  `LGN_ASSERT(a_update_known, update_valid_o |-> !$isunknown(update_o))
  `LGN_ASSERT_KNOWN(a_valid_known, update_valid_o)

endmodule
