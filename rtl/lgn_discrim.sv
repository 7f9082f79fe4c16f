// Carrier and code discriminators of the tracking loops.
// An update is split into four vectoring operations (|E|, |L|, phase and
// frequency) that enter one pipelined CORDIC on four consecutive cycles. Each
// operand pair is first turned into the right half plane and normalized so
// that its larger component fills 32 bits, which keeps the full angle
// resolution for small inputs. The magnitudes then pass a gain-removal stage
// and a pipelined divider forms the normalized early-minus-late code error,
// while the angles and the tag wait in small FIFOs, so that every output of
// an update leaves together Latency cycles after valid_i.
`include "lgn_assert.svh"

module lgn_discrim
  import lgn_pkg::*;
  import lgn_discrim_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         valid_i,
    input  discrim_in_t  in_i,
    output logic         valid_o,
    output discrim_out_t out_o
);

  localparam int unsigned InW = DiscrimInW;
  localparam int unsigned OutW = DiscrimOutW;

  // Inverse CORDIC gain 0.60725293501 as signed powers of two (error below 2^-41)
  localparam int unsigned GainTerms = 15;
  localparam int GainShift[GainTerms] = '{1, 3, 6, 9, 12, 14, 16, 20, 23, 25, 27, 29, 34, 37, 39};
  localparam bit GainNeg[GainTerms] = '{0, 0, 1, 1, 1, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0};
  localparam int unsigned GainNegCount = 6;

  // Magnitude product, two extra fraction bits below the CORDIC LSB
  localparam int unsigned ExtraW = 2;
  localparam int unsigned ProdW = CordicW + ExtraW;
  localparam int unsigned ScaledW = InW + 2;

  // Angles after rounding to LSB 2^-16 cycle
  localparam int unsigned RoundW = AngleW - (AngleFracW - 16);
  localparam logic signed [AngleW-1:0] HalfTurn = AngleW'(1) <<< (AngleFracW - 1);
  localparam logic signed [RoundW-1:0] PhaseMax = RoundW'(16383);
  localparam logic signed [RoundW-1:0] PhaseMin = -RoundW'(16384);
  localparam logic signed [RoundW-1:0] FreqMax = RoundW'(32767);
  localparam logic signed [RoundW-1:0] FreqMin = -RoundW'(32768);

  // Code error
  localparam int unsigned SumW = InW + 1;

  // An entry waits in a FIFO for at most one update every four cycles
  localparam int unsigned TagDepth = (Latency - 1 + 3) / 4;
  localparam int unsigned HoldDepth = (1 + DivSteps + 3) / 4;
  localparam int unsigned HoldPush = Latency - 2 - DivSteps;
  localparam int unsigned TagCountW = $clog2(TagDepth + 1);
  localparam int unsigned HoldCountW = $clog2(HoldDepth + 1);

  function automatic logic [ShiftW-1:0] lead_zeros(logic [InW-1:0] value);
    lead_zeros = ShiftW'(InW);
    for (int unsigned b = 0; b < InW; b++) begin
      if (value[b]) lead_zeros = ShiftW'(InW - 1 - b);
    end
  endfunction

  // Input capture and issue
  discrim_operands_t in_q;
  logic [3:0] issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
    end else begin
      issue_q <= {issue_q[2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      in_q <= '{
          ip: in_i.ip,
          qp: in_i.qp,
          cross_sum: in_i.cross_sum,
          dot_sum: in_i.dot_sum,
          ei: in_i.ei,
          eq: in_i.eq,
          li: in_i.li,
          lq: in_i.lq
      };
    end
  end

  // Operand select and reflection
  discrim_op_e sel_op;
  logic signed [InW-1:0] sel_x, sel_y;
  logic signed [InW:0] refl_x, refl_y;
  logic reflect;

  always_comb begin
    sel_op = OpMagE;
    sel_x  = in_q.ei;
    sel_y  = in_q.eq;
    if (issue_q[1]) begin
      sel_op = OpMagL;
      sel_x  = in_q.li;
      sel_y  = in_q.lq;
    end
    if (issue_q[2]) begin
      sel_op = OpPhase;
      sel_x  = in_q.ip;
      sel_y  = in_q.qp;
    end
    if (issue_q[3]) begin
      sel_op = OpFreq;
      sel_x  = in_q.dot_sum;
      sel_y  = in_q.cross_sum;
    end

    reflect = sel_x[InW-1];
    refl_x  = reflect ? -(InW + 1)'(sel_x) : (InW + 1)'(sel_x);
    refl_y  = reflect ? -(InW + 1)'(sel_y) : (InW + 1)'(sel_y);
  end

  logic pre_valid_q;
  discrim_op_e pre_op_q;
  logic pre_zero_q, pre_turn_q, pre_turn_neg_q;
  logic signed [InW:0] pre_x_q, pre_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= 1'b0;
    end else begin
      pre_valid_q <= |issue_q;
    end
  end

  // A left half-plane frequency operand was turned by half a cycle, which
  // comes back through the initial angle. On the negative x axis (y == 0)
  // it is +0.5 cycle.
  always_ff @(posedge clk_i) begin
    if (|issue_q) begin
      pre_op_q <= sel_op;
      pre_zero_q <= (sel_x == '0) && (sel_y == '0);
      pre_turn_q <= reflect && (sel_op == OpFreq);
      pre_turn_neg_q <= sel_y[InW-1];
      pre_x_q <= refl_x;
      pre_y_q <= refl_y;
    end
  end

  // Normalization
  // The leading-zero count uses the ones' complement of a negative y, which
  // can shift y = -2^k one place too far. The CORDIC width allows for that.
  logic [ShiftW-1:0] norm_shift;
  logic signed [CordicW-1:0] norm_x, norm_y;
  logic signed [AngleW-1:0] norm_z;

  always_comb begin
    norm_shift = lead_zeros(pre_x_q[InW-1:0] | (pre_y_q[InW-1:0] ^ {InW{pre_y_q[InW]}}));
    norm_x = (CordicW'(pre_x_q) <<< norm_shift) <<< GuardW;
    norm_y = (CordicW'(pre_y_q) <<< norm_shift) <<< GuardW;
    if (!pre_turn_q) norm_z = '0;
    else if (pre_turn_neg_q) norm_z = -HalfTurn;
    else norm_z = HalfTurn;
  end

  logic norm_valid_q;
  logic signed [CordicW-1:0] norm_x_q, norm_y_q;
  logic signed [AngleW-1:0] norm_z_q;
  cordic_side_t norm_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= pre_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pre_valid_q) begin
      norm_x_q <= norm_x;
      norm_y_q <= norm_y;
      norm_z_q <= norm_z;
      norm_side_q <= '{op: pre_op_q, zero: pre_zero_q, shift: norm_shift};
    end
  end

  // CORDIC
  logic cordic_valid;
  logic signed [CordicW-1:0] cordic_x;
  logic signed [AngleW-1:0] cordic_z;
  cordic_side_t cordic_side;

  lgn_cordic_vec #(
      .Width(CordicW),
      .SideW($bits(cordic_side_t))
  ) u_cordic (
      .clk_i,
      .rst_ni,
      .valid_i(norm_valid_q),
      .x_i    (norm_x_q),
      .y_i    (norm_y_q),
      .z_i    (norm_z_q),
      .side_i (norm_side_q),
      .valid_o(cordic_valid),
      .x_o    (cordic_x),
      .z_o    (cordic_z),
      .side_o (cordic_side)
  );

  // Angle rounding and saturation
  logic signed [AngleW-1:0] angle_sum;
  logic signed [RoundW-1:0] angle_round;
  logic signed [OutW-1:0] phase_sat, freq_sat;
  logic signed [OutW-1:0] phase_q, freq_q;

  always_comb begin
    angle_sum   = cordic_z + (AngleW'(1) <<< (AngleFracW - 17));
    angle_round = RoundW'(angle_sum >>> (AngleFracW - 16));

    if (cordic_side.zero) phase_sat = '0;
    else if (angle_round > PhaseMax) phase_sat = OutW'(PhaseMax);
    else if (angle_round < PhaseMin) phase_sat = OutW'(PhaseMin);
    else phase_sat = OutW'(angle_round);

    if (cordic_side.zero) freq_sat = '0;
    else if (angle_round > FreqMax) freq_sat = OutW'(FreqMax);
    else if (angle_round < FreqMin) freq_sat = OutW'(FreqMin);
    else freq_sat = OutW'(angle_round);
  end

  always_ff @(posedge clk_i) begin
    if (cordic_valid && cordic_side.op == OpPhase) begin
      phase_q <= phase_sat;
    end
    if (cordic_valid && cordic_side.op == OpFreq) begin
      freq_q <= freq_sat;
    end
  end

  // Gain removal, a carry-save sum of shifted copies
  // Negative terms enter as ones' complement and GainNegCount adds their
  // ones. The sum wraps modulo 2^ProdW, which is harmless because the product
  // itself is positive and fits.
  logic mag_in;
  logic [ProdW-1:0] gain_ext, gain_term, gain_sum, gain_carry, gain_next;

  assign mag_in = cordic_valid && (cordic_side.op == OpMagE || cordic_side.op == OpMagL);

  always_comb begin
    gain_ext   = ProdW'($unsigned(cordic_x)) << ExtraW;
    gain_sum   = ProdW'(GainNegCount);
    gain_carry = '0;
    for (int unsigned t = 0; t < GainTerms; t++) begin
      gain_term = gain_ext >> GainShift[t];
      if (GainNeg[t]) gain_term = ~gain_term;
      gain_next = gain_sum ^ gain_carry ^ gain_term;
      gain_carry = ((gain_sum & gain_carry) | (gain_sum & gain_term) | (gain_carry & gain_term)) << 1;
      gain_sum = gain_next;
    end
  end

  logic prod_valid_q, sum_valid_q, scaled_valid_q;
  discrim_op_e prod_op_q, sum_op_q, scaled_op_q;
  logic [ShiftW-1:0] prod_shift_q, sum_shift_q;
  logic [ProdW-1:0] prod_sum_q, prod_carry_q, sum_q;
  logic [ScaledW-1:0] scaled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q   <= 1'b0;
      sum_valid_q    <= 1'b0;
      scaled_valid_q <= 1'b0;
    end else begin
      prod_valid_q   <= mag_in;
      sum_valid_q    <= prod_valid_q;
      scaled_valid_q <= sum_valid_q;
    end
  end

  logic [ProdW-1:0] sum_select;

  assign sum_select = ProdW'(fast_add(FastAddW'(prod_sum_q), FastAddW'(prod_carry_q), 1'b0));

  always_ff @(posedge clk_i) begin
    if (mag_in) begin
      prod_sum_q   <= gain_sum;
      prod_carry_q <= gain_carry;
      prod_op_q    <= cordic_side.op;
      prod_shift_q <= cordic_side.shift;
    end
    if (prod_valid_q) begin
      sum_q <= sum_select;
      sum_op_q <= prod_op_q;
      sum_shift_q <= prod_shift_q;
    end
    if (sum_valid_q) begin
      scaled_q <= ScaledW'(sum_q >> (sum_shift_q + ShiftW'(GuardW + ExtraW - 1)));
      scaled_op_q <= sum_op_q;
    end
  end

  // Magnitude rounding and saturation
  // A zero pair needs no flag here, since the CORDIC leaves it at zero.
  logic [ScaledW-1:0] mag_round;
  logic [InW-1:0] mag_sat;
  logic [InW-1:0] mag_e_q, mag_l_q;
  logic mag_pair_q;

  always_comb begin
    mag_round = (scaled_q + ScaledW'(1'b1)) >> 1;
    if (mag_round[ScaledW-1:InW] != '0) mag_sat = '1;
    else mag_sat = mag_round[InW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_pair_q <= 1'b0;
    end else begin
      mag_pair_q <= scaled_valid_q && scaled_op_q == OpMagL;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scaled_valid_q && scaled_op_q == OpMagE) mag_e_q <= mag_sat;
    if (scaled_valid_q && scaled_op_q == OpMagL) mag_l_q <= mag_sat;
  end

  // Code error operands
  logic [SumW-1:0] code_sum, code_diff_el, code_diff_le;
  logic code_neg;

  assign code_sum = {1'b0, mag_e_q} + {1'b0, mag_l_q};
  assign code_diff_el = {1'b0, mag_e_q} - {1'b0, mag_l_q};
  assign code_diff_le = {1'b0, mag_l_q} - {1'b0, mag_e_q};
  assign code_neg = code_diff_el[SumW-1];

  logic div_in_valid_q;
  logic [SumW-1:0] div_num_q, div_den_q;
  logic [1:0] div_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_in_valid_q <= 1'b0;
    end else begin
      div_in_valid_q <= mag_pair_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mag_pair_q) begin
      div_num_q  <= code_neg ? code_diff_le : code_diff_el;
      div_den_q  <= code_sum;
      div_side_q <= {code_neg, code_sum == '0};
    end
  end

  logic div_valid;
  logic [CodeErrFracW:0] div_quot;
  logic [1:0] div_side;

  lgn_divider #(
      .Width(SumW),
      .FracW(CodeErrFracW),
      .SideW(2)
  ) u_divider (
      .clk_i,
      .rst_ni,
      .valid_i(div_in_valid_q),
      .num_i  (div_num_q),
      .den_i  (div_den_q),
      .side_i (div_side_q),
      .valid_o(div_valid),
      .quot_o (div_quot),
      .side_o (div_side)
  );

  // Waiting results
  discrim_hold_t hold_in, hold_out;
  logic hold_empty, hold_full, hold_overflow;
  logic [ HoldCountW-1:0] hold_count;
  logic [DiscrimTagW-1:0] tag_out;
  logic tag_empty, tag_full, tag_overflow;
  logic [TagCountW-1:0] tag_count;

  assign hold_in = '{phase: phase_q, freq: freq_q, mag_e: mag_e_q, mag_l: mag_l_q};

  // Both depths cover the most updates that can be in flight at one update
  // every four cycles, so neither FIFO is ever pushed while full
  lgn_fifo #(
      .Width($bits(discrim_hold_t)),
      .Depth(HoldDepth)
  ) u_hold_fifo (
      .clk_i,
      .rst_ni,
      .push_i    (mag_pair_q),
      .data_i    (hold_in),
      .pop_i     (div_valid),
      .data_o    (hold_out),
      .empty_o   (hold_empty),
      .full_o    (hold_full),
      .overflow_o(hold_overflow),
      .count_o   (hold_count)
  );

  lgn_fifo #(
      .Width(DiscrimTagW),
      .Depth(TagDepth)
  ) u_tag_fifo (
      .clk_i,
      .rst_ni,
      .push_i    (valid_i),
      .data_i    (in_i.tag),
      .pop_i     (div_valid),
      .data_o    (tag_out),
      .empty_o   (tag_empty),
      .full_o    (tag_full),
      .overflow_o(tag_overflow),
      .count_o   (tag_count)
  );

  // Code error rounding and output register
  logic [OutW-1:0] code_mag;
  logic signed [OutW-1:0] code_sat;

  always_comb begin
    code_mag = div_quot[CodeErrFracW:1] + OutW'(div_quot[0]);
    if (div_side[0]) code_sat = '0;
    else if (div_side[1]) code_sat = -$signed(code_mag);
    else if (code_mag[OutW-1]) code_sat = {1'b0, {(OutW - 1) {1'b1}}};
    else code_sat = $signed(code_mag);
  end

  logic valid_q;
  discrim_out_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      out_q   <= '0;
    end else begin
      valid_q <= div_valid;
      if (div_valid) begin
        out_q <= '{
            tag: tag_out,
            phase: hold_out.phase,
            freq: hold_out.freq,
            code: code_sat,
            mag_e: hold_out.mag_e,
            mag_l: hold_out.mag_l
        };
      end
    end
  end

  assign valid_o = valid_q;
  assign out_o   = out_q;

  // Assertions
  logic [1:0] cordic_op;
  assign cordic_op = cordic_side.op;

  `LGN_ASSERT_KNOWN(a_valid_i_known, valid_i)
  `LGN_ASSERT_KNOWN(a_valid_o_known, valid_o)
  `LGN_ASSERT(a_in_known, valid_i |-> !$isunknown(in_i))
  `LGN_ASSERT(a_out_known, valid_o |-> !$isunknown(out_o))
  `LGN_ASSERT(a_input_rate, valid_i |-> issue_q[2:0] == '0)
  `LGN_ASSERT(a_op_follows, cordic_valid && cordic_op != '0 |-> $past(cordic_valid))
  `LGN_ASSERT(a_op_order, cordic_valid && cordic_op != '0 |-> $past(cordic_op) + 2'd1 == cordic_op)
  `LGN_ASSERT(a_mag_pair, mag_pair_q |-> $past(scaled_valid_q && scaled_op_q == OpMagE, 2))
  `LGN_ASSERT(a_mag_positive, sum_valid_q |-> !sum_q[ProdW-1])
  `LGN_ASSERT_NEVER(a_hold_overflow, hold_overflow)
  `LGN_ASSERT_NEVER(a_tag_overflow, tag_overflow)
  `LGN_ASSERT(a_hold_room, mag_pair_q && hold_full |-> div_valid)
  `LGN_ASSERT(a_tag_room, valid_i && tag_full |-> div_valid)
  `LGN_ASSERT(a_hold_ready, div_valid |-> !hold_empty)
  `LGN_ASSERT(a_tag_ready, div_valid |-> !tag_empty)
  `LGN_COVER(c_back_to_back, valid_i && issue_q[3])
  `LGN_COVER(c_phase_reflected, issue_q[2] && reflect)
  `LGN_COVER(c_freq_turned_down, pre_valid_q && pre_turn_q && pre_turn_neg_q)
  `LGN_COVER(c_zero_pair, pre_valid_q && pre_zero_q)
  `LGN_COVER(c_code_saturated, div_valid && !div_side[0] && !div_side[1] && code_mag[OutW-1])
  `LGN_COVER(c_code_zero_power, div_valid && div_side[0])

`ifndef SYNTHESIS
  // Every accepted update leaves exactly Latency cycles later
  logic [Latency-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= {pending_q[Latency-2:0], valid_i};
    end
  end

  `LGN_ASSERT(a_fixed_latency, valid_o == pending_q[Latency-1])

  // Each FIFO holds exactly the updates between its push and its pop
  logic [ TagCountW-1:0] tag_in_flight;
  logic [HoldCountW-1:0] hold_in_flight;

  assign tag_in_flight  = TagCountW'($unsigned($countones(pending_q[Latency-2:0])));
  assign hold_in_flight = HoldCountW'($unsigned($countones(pending_q[Latency-2:HoldPush])));

  `LGN_ASSERT(a_tag_count, tag_count == tag_in_flight)
  `LGN_ASSERT(a_hold_count, hold_count == hold_in_flight)
`endif

endmodule
