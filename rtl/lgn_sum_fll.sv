// FLL stages of the coherent sums. The halves of a closed segment are
// scaled, multiplied and added into the cross and dot sums, which are scaled
// once more for the discriminators when the interval closes. The sum row
// rides along and leaves for its write in the eighth cycle.
`include "lgn_assert.svh"

module lgn_sum_fll
  import lgn_pkg::*;
  import lgn_track_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels),
    localparam int unsigned Slots = 2 ** AddrW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       valid_i,
    input interval_t  item_i,
    input sum_row_t   row_i,
    input sum_ctrl_t  ctrl_i,
    input cplx_half_t half1_i,
    input cplx_half_t half2_i,

    input gen_t [Slots-1:0] gen_i,
    input logic [Slots-1:0] running_i,

    output logic                 row_we_o,
    output logic     [AddrW-1:0] row_addr_o,
    output sum_row_t             row_wdata_o,

    output logic        discrim_valid_o,
    output discrim_in_t discrim_o,
    output interval_t   interval_o
);

  localparam int unsigned ShiftW = ScaleShiftW;
  localparam int unsigned HalfW = SumHalfW;
  localparam int unsigned ScaledW = 18;
  localparam int unsigned FllShiftW = 4;
  localparam int unsigned ProdW = 2 * ScaledW;

  typedef struct packed {
    logic signed [HalfW:0] i;
    logic signed [HalfW:0] q;
  } cplx_pre_t;

  typedef struct packed {
    logic signed [ScaledW-1:0] i;
    logic signed [ScaledW-1:0] q;
  } cplx_scaled_t;

  localparam logic signed [HalfW:0] ScaledMax = (HalfW + 1)'({1'b0, {(ScaledW - 1) {1'b1}}});
  localparam logic signed [HalfW:0] ScaledMin = -(HalfW + 1)'({1'b1, {(ScaledW - 1) {1'b0}}});

  // Halves are rounded, not floored, so that the FLL sees no bias from them.
  // The rounded shift runs over two cycles as ((v >>> (s-1)) + 1) >>> 1, which
  // equals (v + 2^(s-1)) >>> s for every shift s >= 1.
  function automatic logic signed [HalfW:0] scale_shift(logic signed [HalfW-1:0] value,
                                                        logic [ShiftW-1:0] shift);
    return (HalfW + 1)'(value) >>> (shift - ShiftW'(1'b1));
  endfunction

  function automatic logic signed [ScaledW-1:0] scale_round(logic signed [HalfW:0] value);
    logic signed [HalfW:0] shifted;
    shifted = (value + $signed((HalfW + 1)'(1'b1))) >>> 1;
    if (shifted > ScaledMax) return $signed(ScaledMax[ScaledW-1:0]);
    if (shifted < ScaledMin) return $signed(ScaledMin[ScaledW-1:0]);
    return $signed(shifted[ScaledW-1:0]);
  endfunction

  function automatic logic [FllAccW-1:0] magnitude(logic signed [FllAccW-1:0] value);
    return $unsigned(value[FllAccW-1] ? -value : value);
  endfunction

  // Shift that brings the larger of cross and dot below 2^30
  function automatic logic [FllShiftW-1:0] fll_shift(logic [FllAccW-1:0] mag);
    fll_shift = '0;
    for (int unsigned b = 30; b < FllAccW; b++) begin
      if (mag[b]) fll_shift = FllShiftW'(b - 29);
    end
  endfunction

  // Rounded shift in two steps: (v + 2^(s-1)) >>> s equals ((v >>> (s-1)) + 1) >>> 1,
  // and the shift leaves the result inside 32 bits, so 33 bits of v >>> (s-1) are kept.
  localparam int unsigned FllRoundW = DiscrimInW + 1;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FllRoundW-1:0] fll_pre_round(logic signed [FllAccW-1:0] value,
                                                         logic [FllShiftW-1:0] shift);
    logic signed [FllAccW:0] wide;
    wide = (FllAccW + 1)'(value);
    if (shift == '0) wide = wide <<< 1;
    else wide = wide >>> (shift - FllShiftW'(1'b1));
    return wide[FllRoundW-1:0];
  endfunction

  function automatic logic signed [DiscrimInW-1:0] fll_round(logic [FllRoundW-1:0] pre);
    logic [FllRoundW-1:0] sum;
    sum = pre + FllRoundW'(1'b1);
    return $signed(sum[FllRoundW-1:1]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Products split on three 6-bit digits of the second operand, the upper
  // one signed
  localparam int unsigned DigitW = ScaledW / 3;
  localparam int unsigned PartW = ScaledW + DigitW;

  typedef struct packed {
    logic signed [PartW-1:0] high;
    logic signed [PartW-1:0] mid;
    logic signed [PartW-1:0] low;
  } partial_t;

  function automatic logic signed [ProdW-1:0] combine(partial_t part);
    return ProdW'(part.low) + (ProdW'(part.mid) <<< DigitW) + (ProdW'(part.high) <<< (2 * DigitW));
  endfunction

  // Three-input accumulate as a carry-save step and two registered halves
  localparam int unsigned AccLowW = FllAccW / 2;
  localparam int unsigned AccHighW = FllAccW - AccLowW;

  typedef struct packed {
    logic [AccHighW-1:0] sum_high;
    logic [AccHighW-1:0] carry_high;
    logic carry;
    logic [AccLowW-1:0] low;
  } acc_part_t;

  function automatic acc_part_t acc_low(logic [FllAccW-1:0] a, logic [FllAccW-1:0] b,
                                        logic [FllAccW-1:0] c, logic carry_in);
    logic [FllAccW-1:0] sum, carry;
    logic [AccLowW:0] low;
    sum = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    low = {1'b0, sum[AccLowW-1:0]} + {1'b0, carry[AccLowW-1:0]} + (AccLowW + 1)'(carry_in);
    acc_low = '{
        sum_high: sum[FllAccW-1:AccLowW],
        carry_high: carry[FllAccW-1:AccLowW],
        carry: low[AccLowW],
        low: low[AccLowW-1:0]
    };
  endfunction

  function automatic logic signed [FllAccW-1:0] acc_high(acc_part_t part);
    logic [AccHighW-1:0] high;
    high = part.sum_high + part.carry_high + AccHighW'(part.carry);
    return $signed({high, part.low});
  endfunction

  logic [11:4] valid_q;

  // Cycle 4: shift the halves to one bit above the rounding point
  interval_t item4_q;
  sum_row_t row4_q;
  sum_ctrl_t ctrl4_q;
  cplx_half_t half1_q, half2_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      item4_q <= item_i;
      row4_q  <= row_i;
      ctrl4_q <= ctrl_i;
      half1_q <= half1_i;
      half2_q <= half2_i;
    end
  end

  cplx_pre_t pre1_d, pre2_d;

  always_comb begin
    pre1_d.i = scale_shift(half1_q.i, ctrl4_q.shift);
    pre1_d.q = scale_shift(half1_q.q, ctrl4_q.shift);
    pre2_d.i = scale_shift(half2_q.i, ctrl4_q.shift);
    pre2_d.q = scale_shift(half2_q.q, ctrl4_q.shift);
  end

  // Cycle 5: round and saturate the halves
  interval_t item5_q;
  sum_row_t  row5_q;
  sum_ctrl_t ctrl5_q;
  cplx_pre_t pre1_q, pre2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      item5_q <= item4_q;
      row5_q  <= row4_q;
      ctrl5_q <= ctrl4_q;
      pre1_q  <= pre1_d;
      pre2_q  <= pre2_d;
    end
  end

  cplx_scaled_t scaled1_d, scaled2_d;

  always_comb begin
    scaled1_d.i = scale_round(pre1_q.i);
    scaled1_d.q = scale_round(pre1_q.q);
    scaled2_d.i = scale_round(pre2_q.i);
    scaled2_d.q = scale_round(pre2_q.q);
  end

  // Cycle 6: partial products
  interval_t item6_q;
  sum_row_t  row6_q;
  sum_ctrl_t ctrl6_q;
  cplx_scaled_t scaled1_q, scaled2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      item6_q   <= item5_q;
      row6_q    <= row5_q;
      ctrl6_q   <= ctrl5_q;
      scaled1_q <= scaled1_d;
      scaled2_q <= scaled2_d;
    end
  end

  partial_t part_ii_d, part_qq_d, part_iq_d, part_qi_d;

  // Digit products written out as gates, as synthesis sized a * too lightly here
  logic signed [ScaledW-1:0] mul_a[4], mul_b[4];
  partial_t part_d[4];

  assign mul_a = '{scaled1_q.i, scaled1_q.q, scaled1_q.i, scaled1_q.q};
  assign mul_b = '{scaled2_q.i, scaled2_q.q, scaled2_q.q, scaled2_q.i};

  for (genvar k = 0; k < 4; k++) begin : g_part
    logic signed [DigitW:0] digit[3];
    logic signed [PartW-1:0] prod[3];

    assign digit[0] = $signed({1'b0, mul_b[k][DigitW-1:0]});
    assign digit[1] = $signed({1'b0, mul_b[k][2*DigitW-1:DigitW]});
    assign digit[2] = (DigitW + 1)'($signed(mul_b[k][ScaledW-1:2*DigitW]));

    for (genvar d = 0; d < 3; d++) begin : g_digit
      lgn_multiplier #(
          .AW   (ScaledW),
          .BW   (DigitW + 1),
          .ProdW(PartW)
      ) u_mul (
          .a_i   (mul_a[k]),
          .b_i   (digit[d]),
          .prod_o(prod[d])
      );
    end

    assign part_d[k] = '{low: prod[0], mid: prod[1], high: prod[2]};
  end

  assign part_ii_d = part_d[0];
  assign part_qq_d = part_d[1];
  assign part_iq_d = part_d[2];
  assign part_qi_d = part_d[3];

  // Cycle 7: products, zero outside a segment end
  interval_t item7_q;
  sum_row_t  row7_q;
  sum_ctrl_t ctrl7_q;
  partial_t part_ii_q, part_qq_q, part_iq_q, part_qi_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      item7_q   <= item6_q;
      row7_q    <= row6_q;
      ctrl7_q   <= ctrl6_q;
      part_ii_q <= part_ii_d;
      part_qq_q <= part_qq_d;
      part_iq_q <= part_iq_d;
      part_qi_q <= part_qi_d;
    end
  end

  logic signed [ProdW-1:0] prod_ii_d, prod_qq_d, prod_iq_d, prod_qi_d;

  assign prod_ii_d = ctrl7_q.seg_end ? combine(part_ii_q) : ProdW'(0);
  assign prod_qq_d = ctrl7_q.seg_end ? combine(part_qq_q) : ProdW'(0);
  assign prod_iq_d = ctrl7_q.seg_end ? combine(part_iq_q) : ProdW'(0);
  assign prod_qi_d = ctrl7_q.seg_end ? combine(part_qi_q) : ProdW'(0);

  // Cycle 8: cross and dot, carry-save and lower half
  interval_t item8_q;
  sum_row_t  row8_q;
  sum_ctrl_t ctrl8_q;
  logic signed [ProdW-1:0] prod_ii_q, prod_qq_q, prod_iq_q, prod_qi_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      item8_q   <= item7_q;
      row8_q    <= row7_q;
      ctrl8_q   <= ctrl7_q;
      prod_ii_q <= prod_ii_d;
      prod_qq_q <= prod_qq_d;
      prod_iq_q <= prod_iq_d;
      prod_qi_q <= prod_qi_d;
    end
  end

  acc_part_t cross_part_d, dot_part_d;

  logic [FllAccW-1:0] cross_acc8, dot_acc8, iq8, qi8, ii8, qq8;

  assign cross_acc8 = $unsigned(row8_q.cross_acc);
  assign dot_acc8 = $unsigned(row8_q.dot_acc);
  assign iq8 = $unsigned(FllAccW'(prod_iq_q));
  assign qi8 = $unsigned(FllAccW'(prod_qi_q));
  assign ii8 = $unsigned(FllAccW'(prod_ii_q));
  assign qq8 = $unsigned(FllAccW'(prod_qq_q));
  assign cross_part_d = acc_low(cross_acc8, iq8, ~qi8, 1'b1);
  assign dot_part_d = acc_low(dot_acc8, ii8, qq8, 1'b0);

  // Cycle 9: upper half
  interval_t item9_q;
  sum_row_t  row9_q;
  sum_ctrl_t ctrl9_q;
  acc_part_t cross_part_q, dot_part_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      item9_q <= item8_q;
      row9_q <= row8_q;
      ctrl9_q <= ctrl8_q;
      cross_part_q <= cross_part_d;
      dot_part_q <= dot_part_d;
    end
  end

  sum_row_t row10_d;

  always_comb begin
    row10_d = row9_q;
    row10_d.cross_acc = acc_high(cross_part_q);
    row10_d.dot_acc = acc_high(dot_part_q);
  end

  // Cycle 10: FLL shift, clearing at the interval end
  // The last stages use only part of the item and of the control they carry
  /* verilator lint_off UNUSEDSIGNAL */
  interval_t item10_q, item11_q, item12_q, item13_q;
  sum_ctrl_t ctrl10_q, ctrl11_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sum_row_t row10_q, row11_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      item10_q <= item9_q;
      row10_q  <= row10_d;
      ctrl10_q <= ctrl9_q;
    end
  end

  logic [FllShiftW-1:0] fll_shift10;
  sum_row_t row11_d;
  discrim_in_t discrim11_d;

  always_comb begin
    fll_shift10 = fll_shift(magnitude(row10_q.cross_acc) | magnitude(row10_q.dot_acc));
    discrim11_d = '{
        tag: DiscrimTagW'({item10_q.gen, item10_q.chan}),
        ip: row10_q.sum_p.i,
        qp: row10_q.sum_p.q,
        cross_sum: '0,
        dot_sum: '0,
        ei: row10_q.sum_e.i,
        eq: row10_q.sum_e.q,
        li: row10_q.sum_l.i,
        lq: row10_q.sum_l.q
    };
    row11_d = row10_q;
    if (ctrl10_q.interval_end) begin
      row11_d.sum_p = '0;
      row11_d.sum_e = '0;
      row11_d.sum_l = '0;
      row11_d.bit_p = '0;
      row11_d.bit_e = '0;
      row11_d.bit_l = '0;
      row11_d.half = '0;
      row11_d.cross_acc = '0;
      row11_d.dot_acc = '0;
    end
  end

  // Cycle 11: row write, FLL sums shifted to one bit above the rounding point
  discrim_in_t discrim11_q, discrim12_q, discrim13_q;
  logic signed [FllAccW-1:0] cross11_q, dot11_q;
  logic [FllShiftW-1:0] fll_shift11_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[10]) begin
      item11_q <= item10_q;
      row11_q <= row11_d;
      ctrl11_q <= ctrl10_q;
      discrim11_q <= discrim11_d;
      cross11_q <= row10_q.cross_acc;
      dot11_q <= row10_q.dot_acc;
      fll_shift11_q <= fll_shift10;
    end
  end


  // Cycle 11 decision
  logic item11_current;
  logic [13:12] send_q;

  assign item11_current = valid_q[11] && running_i[item11_q.chan[AddrW-1:0]] &&
      (gen_i[item11_q.chan[AddrW-1:0]] == item11_q.gen);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) send_q <= '0;
    else send_q <= {send_q[12], item11_current && ctrl11_q.send};
  end

  // Cycle 12: rounding
  logic [FllRoundW-1:0] cross_pre12_q, dot_pre12_q;

  always_ff @(posedge clk_i) begin
    if (item11_current && ctrl11_q.send) begin
      item12_q <= item11_q;
      discrim12_q <= discrim11_q;
      cross_pre12_q <= fll_pre_round(cross11_q, fll_shift11_q);
      dot_pre12_q <= fll_pre_round(dot11_q, fll_shift11_q);
    end
    if (send_q[12]) begin
      item13_q <= item12_q;
      discrim13_q <= discrim12_q;
      discrim13_q.cross_sum <= fll_round(cross_pre12_q);
      discrim13_q.dot_sum <= fll_round(dot_pre12_q);
    end
  end

  // Cycle 13: discriminator request
  logic item13_current;

  assign item13_current = send_q[13] && running_i[item13_q.chan[AddrW-1:0]] &&
      (gen_i[item13_q.chan[AddrW-1:0]] == item13_q.gen);
  assign discrim_valid_o = item13_current;
  assign discrim_o = discrim13_q;
  assign interval_o = item13_q;

  assign row_we_o = item11_current && ctrl11_q.write;
  assign row_addr_o = item11_q.chan[AddrW-1:0];
  assign row_wdata_o = row11_q;

  // Valid pipeline, index k holds the item in its cycle k
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[10:4], valid_i};
  end

  // Assertions
  `LGN_ASSERT(a_scale_shift_nonzero, valid_q[4] |-> ctrl4_q.shift != '0)
  `LGN_ASSERT(a_discrim_rate,
              discrim_valid_o |=> !discrim_valid_o ##1 !discrim_valid_o ##1 !discrim_valid_o)
  `LGN_ASSERT(a_discrim_known, discrim_valid_o |-> !$isunknown({discrim_o, interval_o}))

endmodule
