// One complex adaptive notch filter. A two-pole notch whose zero z is moved by a
// normalized LMS step estimates the tone t that it would remove, and locks when the
// average power of t passes the threshold. The work of a sample is spread over eight
// steps, one per cycle, which take turns on four shared multipliers, so a new sample
// may start only every eighth cycle. A serial CORDIC turns snapshots of z into the
// frequency report.
`include "lgn_assert.svh"

module lgn_notch
  import lgn_notch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input notch_cfg_t cfg_i,

    // x_i is read two cycles after start_i; tone_o and y_o follow one cycle later
    input  logic          start_i,
    input  notch_sample_t x_i,
    output notch_tone_t   tone_o,
    output notch_sample_t y_o,

    output logic          lock_o,
    output logic          event_o,
    output notch_status_t status_o
);

  localparam int unsigned Steps = 8;
  localparam int unsigned MulW = ZeroW;
  localparam int unsigned ProdW = 2 * MulW;
  localparam int unsigned ProductW = ZeroW + ArW + 1;
  localparam int unsigned ArProdW = ProductW - ZeroFracW;
  localparam int unsigned GradW = NotchSampleW + ArW + 1;
  localparam int unsigned GradShiftedW = GradW + ZeroFracW;
  localparam int unsigned DeltaW = ZeroW + 1;
  localparam int unsigned ExpW = $clog2(ArPowerW);
  localparam int unsigned ShiftW = $clog2(ArPowerW + 16);
  localparam logic [ProdW-1:0] UnitSquare = ProdW'(1) << (2 * ZeroFracW);

  typedef logic signed [MulW-1:0] operand_t;
  typedef logic signed [ProdW-1:0] product_t;
  typedef logic signed [ArW-1:0] ar_t;
  typedef logic signed [ZeroW-1:0] zero_t;

  function automatic logic signed [ToneW-1:0] sat_tone(logic signed [ArProdW-1:0] value);
    if (value > ArProdW'(2 ** (ToneW - 1) - 1)) return ToneW'(2 ** (ToneW - 1) - 1);
    if (value < -ArProdW'(2 ** (ToneW - 1))) return ToneW'(-(2 ** (ToneW - 1)));
    return ToneW'(value);
  endfunction

  function automatic ar_t sat_ar(logic signed [ArProdW+1:0] value);
    if (value > (ArProdW + 2)'(2 ** (ArW - 1) - 1)) return ArW'(2 ** (ArW - 1) - 1);
    if (value < -(ArProdW + 2)'(2 ** (ArW - 1))) return ArW'(-(2 ** (ArW - 1)));
    return ArW'(value);
  endfunction

  function automatic logic signed [NotchSampleW-1:0] sat_sample(logic signed [ToneW:0] value);
    if (value > (ToneW + 1)'(2 ** (NotchSampleW - 1) - 1))
      return NotchSampleW'(2 ** (NotchSampleW - 1) - 1);
    if (value < -(ToneW + 1)'(2 ** (NotchSampleW - 1)))
      return NotchSampleW'(-(2 ** (NotchSampleW - 1)));
    return NotchSampleW'(value);
  endfunction

  function automatic logic signed [DeltaW-1:0] sat_delta(logic signed [GradShiftedW-1:0] value);
    if (value > GradShiftedW'(2 ** (DeltaW - 1) - 1)) return DeltaW'(2 ** (DeltaW - 1) - 1);
    if (value < -GradShiftedW'(2 ** (DeltaW - 1))) return DeltaW'(-(2 ** (DeltaW - 1)));
    return DeltaW'(value);
  endfunction

  function automatic zero_t sat_zero(logic signed [DeltaW:0] value);
    if (value > (DeltaW + 1)'(2 ** (ZeroW - 1) - 1)) return ZeroW'(2 ** (ZeroW - 1) - 1);
    if (value < -(DeltaW + 1)'(2 ** (ZeroW - 1))) return ZeroW'(-(2 ** (ZeroW - 1)));
    return ZeroW'(value);
  endfunction

  // floor(log2(value)), zero for a zero value
  function automatic logic [ExpW-1:0] exponent(logic [ArPowerW-1:0] value);
    logic [ExpW-1:0] result;
    result = '0;
    for (int unsigned bit_index = 1; bit_index < ArPowerW; bit_index++) begin
      if (value[bit_index]) result = ExpW'(bit_index);
    end
    return result;
  endfunction

  // Step sequence
  logic [Steps-1:1] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) step_q <= '0;
    else step_q <= {step_q[Steps-2:1], start_i};
  end

  // Filter state
  zero_t zero_re_q, zero_im_q, zero_re_d, zero_im_d;
  ar_t ar_re_q, ar_im_q, ar_re_d, ar_im_d;
  logic [ArPowerW-1:0] ar_power_q, ar_power_d;
  logic [TonePowerW-1:0] tone_power_q, tone_power_d;
  logic lock_q, lock_next, event_q;

  // Step results
  logic signed [ArProdW-1:0] p_re_q, p_im_q;
  notch_tone_t   tone_q;
  notch_sample_t y_q;
  ar_t a_re_q, a_im_q;
  logic [ArPowerW-1:0] ar_square_q, ar_power_shift_q;
  logic signed [DeltaW-1:0] delta_re_q, delta_im_q;
  zero_t cand_re_q, cand_im_q;
  logic [TonePowerW-1:0] tone_square_q, tone_power_shift_q;

  // Shared multipliers
  operand_t mul_a_d[4], mul_b_d[4], mul_a_q[4], mul_b_q[4];
  product_t prod_q[4];
  notch_tone_t tone_d;
  notch_sample_t y_d;
  zero_t cand_re_d, cand_im_d;
  logic step0_next;

  function automatic operand_t pick(logic select, operand_t value);
    operand_t result;
    result = '0;
    if (select) result = value;
    return result;
  endfunction

  // The operands are registered, so each step's operands are picked in the cycle
  // before it from the next-state values. Step 0 cannot be foreseen, because a
  // start may come in any later cycle, so its operands are loaded in every cycle
  // that loads nothing else. The steps that load are one-hot, so the selection is
  // an AND-OR of the step flags rather than a priority chain.
  assign step0_next = !(start_i || step_q[2] || step_q[3] || step_q[5]);

  always_comb begin
    operand_t a_step0[4], b_step0[4], a_step3[4], b_step3[4];
    a_step0 = '{
        operand_t'(zero_re_d),
        operand_t'(zero_im_d),
        operand_t'(zero_re_d),
        operand_t'(zero_im_d)
    };
    b_step0 = '{operand_t'(ar_re_d), operand_t'(ar_im_d), operand_t'(ar_im_d), operand_t'(ar_re_d)};
    a_step3 = '{operand_t'(y_d.re), operand_t'(y_d.im), operand_t'(y_d.im), operand_t'(y_d.re)};
    b_step3 = '{operand_t'(ar_re_d), operand_t'(ar_im_d), operand_t'(ar_re_d), operand_t'(ar_im_d)};
    for (int unsigned k = 0; k < 4; k++) begin
      mul_a_d[k] = pick(step0_next, a_step0[k]) | pick(step_q[2], a_step3[k]);
      mul_b_d[k] = pick(step0_next, b_step0[k]) | pick(step_q[2], b_step3[k]);
    end
    mul_a_d[0] = mul_a_d[0] | pick(start_i, operand_t'(ar_re_d)) |
        pick(step_q[3], operand_t'(tone_d.re)) | pick(step_q[5], operand_t'(cand_re_d));
    mul_b_d[0] = mul_b_d[0] | pick(start_i, operand_t'(ar_re_d)) |
        pick(step_q[3], operand_t'(tone_d.re)) | pick(step_q[5], operand_t'(cand_re_d));
    mul_a_d[1] = mul_a_d[1] | pick(start_i, operand_t'(ar_im_d)) |
        pick(step_q[3], operand_t'(tone_d.im)) | pick(step_q[5], operand_t'(cand_im_d));
    mul_b_d[1] = mul_b_d[1] | pick(start_i, operand_t'(ar_im_d)) |
        pick(step_q[3], operand_t'(tone_d.im)) | pick(step_q[5], operand_t'(cand_im_d));
  end

  // Products written out as gates, as synthesis sized a * too lightly here
  product_t prod_d[4];

  for (genvar k = 0; k < 4; k++) begin : g_mul
    lgn_multiplier #(
        .AW   (MulW),
        .BW   (MulW),
        .ProdW(ProdW)
    ) u_mul (
        .a_i   (mul_a_q[k]),
        .b_i   (mul_b_q[k]),
        .prod_o(prod_d[k])
    );
  end

  always_ff @(posedge clk_i) begin
    mul_a_q <= mul_a_d;
    mul_b_q <= mul_b_d;
    prod_q <= prod_d;
  end

  // Step 1: p = z s
  logic signed [ProductW-1:0] p_re_full, p_im_full;

  assign p_re_full = ProductW'(prod_q[0]) - ProductW'(prod_q[1]);
  assign p_im_full = ProductW'(prod_q[2]) + ProductW'(prod_q[3]);

  // The pole's shift is taken here, a step early, to keep the pole setting's
  // fanout off the AR output of step 2
  logic signed [ArProdW-1:0] p_re, p_im, p_re_shift_q, p_im_shift_q;

  assign p_re = ArProdW'(p_re_full >>> ZeroFracW);
  assign p_im = ArProdW'(p_im_full >>> ZeroFracW);

  always_ff @(posedge clk_i) begin
    if (step_q[1]) begin
      p_re_q <= p_re;
      p_im_q <= p_im;
      p_re_shift_q <= p_re >>> cfg_i.pole;
      p_im_shift_q <= p_im >>> cfg_i.pole;
    end
  end

  // Step 2: tone, AR output and notch output
  notch_tone_t tone;
  always_comb begin
    tone = '0;
    if (cfg_i.enable) begin
      tone.re = sat_tone(p_re_shift_q);
      tone.im = sat_tone(p_im_shift_q);
    end
  end

  always_comb begin
    tone_d = tone_q;
    if (!cfg_i.enable) tone_d = '0;
    else if (step_q[2]) tone_d = tone;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tone_q <= '0;
    else tone_q <= tone_d;
  end

  assign y_d.re = sat_sample((ToneW + 1)'(x_i.re) - (ToneW + 1)'(tone.re));
  assign y_d.im = sat_sample((ToneW + 1)'(x_i.im) - (ToneW + 1)'(tone.im));

  always_ff @(posedge clk_i) begin
    if (step_q[2]) begin
      a_re_q <= sat_ar((ArProdW + 2)'(x_i.re) + (ArProdW + 2)'(p_re_q) - (ArProdW + 2)'(tone.re));
      a_im_q <= sat_ar((ArProdW + 2)'(x_i.im) + (ArProdW + 2)'(p_im_q) - (ArProdW + 2)'(tone.im));
      y_q <= y_d;
      ar_square_q <= (ArPowerW'($unsigned(prod_q[0])) + ArPowerW'($unsigned(prod_q[1]))) >> cfg_i.avg;
    end
  end

  // Step 4: normalized LMS step
  logic signed [GradW-1:0] grad_re, grad_im;
  logic [ShiftW-1:0] norm_shift;

  assign grad_re = GradW'(prod_q[0]) + GradW'(prod_q[1]);
  assign grad_im = GradW'(prod_q[2]) - GradW'(prod_q[3]);
  assign norm_shift = ShiftW'(cfg_i.step) + exponent(ar_power_q);

  always_ff @(posedge clk_i) begin
    if (step_q[4]) begin
      delta_re_q <= sat_delta((GradShiftedW'(grad_re) <<< ZeroFracW) >>> norm_shift);
      delta_im_q <= sat_delta((GradShiftedW'(grad_im) <<< ZeroFracW) >>> norm_shift);
    end
  end

  // Step 5: candidate zero and tone power sample
  assign cand_re_d = sat_zero((DeltaW + 1)'(zero_re_q) + (DeltaW + 1)'(delta_re_q));
  assign cand_im_d = sat_zero((DeltaW + 1)'(zero_im_q) + (DeltaW + 1)'(delta_im_q));

  always_ff @(posedge clk_i) begin
    if (step_q[5]) begin
      cand_re_q <= cand_re_d;
      cand_im_q <= cand_im_d;
      tone_square_q <= (TonePowerW'($unsigned(prod_q[0])) + TonePowerW'($unsigned(prod_q[1]))) >> cfg_i.avg;
    end
  end

  // Steps 3, 6 and 7: state updates and lock
  logic [ProdW-1:0] cand_square;
  logic cand_inside, lock_d;

  assign cand_square = $unsigned(prod_q[0]) + $unsigned(prod_q[1]);
  assign cand_inside = cand_square <= UnitSquare;

  always_comb begin
    lock_d = lock_q;
    if (!lock_q && tone_power_q >= cfg_i.thresh) lock_d = 1'b1;
    if (lock_q && tone_power_q < (cfg_i.thresh >> 1)) lock_d = 1'b0;
  end

  // A disabled filter holds its state at zero
  always_comb begin
    zero_re_d = zero_re_q;
    zero_im_d = zero_im_q;
    ar_re_d = ar_re_q;
    ar_im_d = ar_im_q;
    ar_power_d = ar_power_q;
    tone_power_d = tone_power_q;
    lock_next = lock_q;
    if (step_q[3]) begin
      ar_re_d = a_re_q;
      ar_im_d = a_im_q;
      ar_power_d = ar_power_q + ar_square_q - ar_power_shift_q;
    end
    if (step_q[6]) begin
      tone_power_d = tone_power_q + tone_square_q - tone_power_shift_q;
    end
    if (step_q[7]) begin
      if (cand_inside) begin
        zero_re_d = cand_re_q;
        zero_im_d = cand_im_q;
      end
      lock_next = lock_d;
    end
    if (!cfg_i.enable) begin
      zero_re_d = '0;
      zero_im_d = '0;
      ar_re_d = '0;
      ar_im_d = '0;
      ar_power_d = '0;
      tone_power_d = '0;
      lock_next = 1'b0;
    end
  end

  // Averaged powers shifted a cycle ahead of their updates, off the path from
  // the averaging setting. A new setting reaches the shifted power a cycle
  // late, and the powers only move every eight cycles.
  always_ff @(posedge clk_i) begin
    ar_power_shift_q <= ar_power_q >> cfg_i.avg;
    tone_power_shift_q <= tone_power_q >> cfg_i.avg;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_re_q <= '0;
      zero_im_q <= '0;
      ar_re_q <= '0;
      ar_im_q <= '0;
      ar_power_q <= '0;
      tone_power_q <= '0;
      lock_q <= 1'b0;
      event_q <= 1'b0;
    end else begin
      zero_re_q <= zero_re_d;
      zero_im_q <= zero_im_d;
      ar_re_q <= ar_re_d;
      ar_im_q <= ar_im_d;
      ar_power_q <= ar_power_d;
      tone_power_q <= tone_power_d;
      lock_q <= lock_next;
      event_q <= cfg_i.enable && (lock_next != lock_q);
    end
  end

  assign tone_o  = tone_q;
  assign y_o     = y_q;
  assign lock_o  = lock_q;
  assign event_o = event_q;

  // Frequency report by a serial CORDIC
  localparam int unsigned Iterations = 20;
  localparam int unsigned IterW = $clog2(Iterations);
  localparam int unsigned AngleW = 24;
  localparam int unsigned RotW = ZeroW + 2;

  // atan(2^-i) / (2 pi), LSB 2^-24 cycle, for every value of the iteration count
  localparam logic [AngleW-1:0] AtanTable[2**IterW] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81,
      24'd41,
      24'd20,
      24'd10,
      24'd5,
      24'd3,
      24'd1,
      24'd1,
      24'd0,
      24'd0,
      24'd0,
      24'd0,
      24'd0,
      24'd0,
      24'd0,
      24'd0,
      24'd0
  };

  logic rotating_q, origin_q;
  logic [IterW-1:0] iter_q;
  logic signed [RotW-1:0] rot_x_q, rot_y_q, rot_x_step, rot_y_step;
  logic [AngleW-1:0] angle_q;
  logic [NotchFreqW-1:0] angle_rounded;
  logic signed [NotchFreqW-1:0] freq_q;

  assign rot_x_step = rot_x_q >>> iter_q;
  assign rot_y_step = rot_y_q >>> iter_q;
  // Round to the report LSB
  assign angle_rounded = angle_q[AngleW-1-:NotchFreqW] + NotchFreqW'(angle_q[AngleW-NotchFreqW-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotating_q <= 1'b0;
      origin_q <= 1'b0;
      iter_q <= '0;
      rot_x_q <= '0;
      rot_y_q <= '0;
      angle_q <= '0;
      freq_q <= '0;
    end else if (!cfg_i.enable) begin
      rotating_q <= 1'b0;
      iter_q <= '0;
      freq_q <= '0;
    end else if (!rotating_q) begin
      // Turn a zero in the left half-plane by half a cycle first
      rotating_q <= 1'b1;
      iter_q <= '0;
      origin_q <= (zero_re_q == '0) && (zero_im_q == '0);
      rot_x_q <= zero_re_q[ZeroW-1] ? -RotW'(zero_re_q) : RotW'(zero_re_q);
      rot_y_q <= zero_re_q[ZeroW-1] ? -RotW'(zero_im_q) : RotW'(zero_im_q);
      angle_q <= zero_re_q[ZeroW-1] ? AngleW'(2 ** (AngleW - 1)) : '0;
    end else begin
      if (rot_y_q >= 0) begin
        rot_x_q <= rot_x_q + rot_y_step;
        rot_y_q <= rot_y_q - rot_x_step;
        angle_q <= angle_q + AtanTable[iter_q];
      end else begin
        rot_x_q <= rot_x_q - rot_y_step;
        rot_y_q <= rot_y_q + rot_x_step;
        angle_q <= angle_q - AtanTable[iter_q];
      end
      iter_q <= iter_q + 1'b1;
      if (iter_q == IterW'(Iterations - 1)) begin
        rotating_q <= 1'b0;
        freq_q <= $signed(origin_q ? '0 : angle_rounded);
      end
    end
  end

  assign status_o.lock = lock_q;
  assign status_o.freq = freq_q;
  assign status_o.power = tone_power_q;
  assign status_o.zero_re = zero_re_q[ZeroW-1-:ZeroReportW];
  assign status_o.zero_im = zero_im_q[ZeroW-1-:ZeroReportW];

  // Assertions
`ifndef SYNTHESIS
  longint zero_square;
  assign zero_square = longint'(zero_re_q) * longint'(zero_re_q) +
      longint'(zero_im_q) * longint'(zero_im_q);
`endif

  `LGN_ASSERT_NEVER(a_start_spacing, start_i && (|step_q))
  `LGN_ASSERT(a_steps_onehot, $onehot0({step_q, start_i}))
  `LGN_ASSERT(a_zero_inside, zero_square <= (longint'(1) << (2 * ZeroFracW)))
  `LGN_ASSERT(a_event_on_change, event_q |-> lock_q != $past(lock_q))
  `LGN_ASSERT_KNOWN(a_lock_known, {lock_q, event_q})
  `LGN_ASSERT(a_disabled_idle, !cfg_i.enable |=> !lock_q && tone_q == '0)
  `LGN_COVER(c_lock, event_q && lock_q)
  `LGN_COVER(c_loss, event_q && !lock_q)
  `LGN_COVER(c_zero_refused, step_q[7] && cfg_i.enable && !cand_inside)

endmodule
