`include "lgn_assert.svh"

// Carrier and code NCO step of one channel pass, shared by the eight slots of a bank.
// A pass enters with the channel's state for sample n and leaves three cycles later
// with the state for sample n + 1. The code frequency of sample n + 1 depends on the
// carrier frequency of n + 1 through the aiding product, so we compute it during this
// pass and it reaches the context seven cycles after the read, just before the slot's
// next pass.
module lgn_nco
  import lgn_pkg::*;
  import lgn_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stage 0: context read
    input logic                         valid_i,
    input logic        [     SlotW-1:0] slot_i,
    input nco_state_t                   state_i,
    input logic        [ CodeFreqW-1:0] code_step_i,
    input logic        [     ChipW-1:0] code_len_i,
    input logic        [CodeRatioW-1:0] ratio_i,
    input logic signed [ CarrFreqW-1:0] if_i,

    // Passes of this slot in flight are dropped
    input logic             kill_i,
    input logic [SlotW-1:0] kill_slot_i,

    // Stage 1 results
    output logic [ChipW-1:0] chip_next_o,
    output logic             chip_wrap_o,

    // Stage 2 inputs and results
    input  logic                        hold_i,
    input  logic                        apply_i,
    input  logic signed [CarrFreqW-1:0] apply_freq_i,
    input  logic signed [CarrRateW-1:0] apply_rate_i,
    input  logic        [CodeFreqW-1:0] apply_code_freq_i,
    output logic        [    StepW-1:0] steps_o,
    output logic                        chip_advance_o,

    // Stage 3 result: state for the next sample
    output nco_state_t state_o,

    // Stage 7 result: code frequency for the next sample, written to the context
    output logic                 step_valid_o,
    output logic [    SlotW-1:0] step_slot_o,
    output logic [CodeFreqW-1:0] code_step_o
);

  localparam int unsigned FreqExtW = CarrFreqW + CarrFreqExtW;
  localparam int unsigned LowW = 20;
  localparam int unsigned ThetaHighW = CarrPhaseW - LowW;
  localparam int unsigned EighthLsb = CodeFracW - 3;
  localparam int unsigned PhiMidW = EighthLsb - LowW;
  localparam int unsigned FreqSplit = 37;
  localparam int unsigned FreqMidW = FreqSplit - LowW;
  localparam int unsigned FreqTopW = FreqExtW - FreqSplit;
  localparam int unsigned HalfW = CarrPhaseW / 2;
  localparam int unsigned DiffW = CarrFreqW + 1;
  localparam int unsigned PartW = 17;
  localparam int unsigned ProdLowW = 40;
  localparam int unsigned ProdHighW = CodeFreqW + 30 - ProdLowW;

  function automatic logic keep(logic valid, logic [SlotW-1:0] slot, logic kill,
                                logic [SlotW-1:0] kill_slot);
    return valid && !(kill && slot == kill_slot);
  endfunction

  // Stage 0: low pieces. The context read mux comes first in this stage, so the
  // pieces are kept to 20 bits and the rest of each sum goes to the later stages.
  logic [LowW-1:0] freq_now_low;
  logic [LowW:0] theta_low_sum;
  logic [LowW:0] phi_low_sum;
  logic [LowW:0] freq_low_sum;
  logic [ChipW-1:0] chip_inc;

  assign freq_now_low = state_i.freq[CarrFreqExtW+:LowW];
  assign theta_low_sum = {1'b0, state_i.theta[LowW-1:0]} + {1'b0, freq_now_low};
  assign phi_low_sum = {1'b0, state_i.phi[LowW-1:0]} + {1'b0, code_step_i[LowW-1:0]};
  assign freq_low_sum = {1'b0, state_i.freq[LowW-1:0]} + {1'b0, state_i.rate[LowW-1:0]};
  assign chip_inc = state_i.chip + 1'b1;

  logic s1_valid_q;
  logic [SlotW-1:0] s1_slot_q;
  nco_state_t s1_state_q;
  logic [CodeFreqW-1:LowW] s1_step_high_q;
  logic [LowW:0] s1_theta_low_q, s1_phi_low_q, s1_freq_low_q;
  logic [ChipW-1:0] s1_chip_next_q;
  logic s1_wrap_q;
  logic [CodeRatioW-1:0] s1_ratio_q;
  logic signed [CarrFreqW-1:0] s1_if_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= keep(valid_i, slot_i, kill_i, kill_slot_i);
    end
  end

  always_ff @(posedge clk_i) begin
    s1_slot_q <= slot_i;
    s1_state_q <= state_i;
    s1_step_high_q <= code_step_i[CodeFreqW-1:LowW];
    s1_theta_low_q <= theta_low_sum;
    s1_phi_low_q <= phi_low_sum;
    s1_freq_low_q <= freq_low_sum;
    s1_wrap_q <= chip_inc == code_len_i;
    s1_chip_next_q <= (chip_inc == code_len_i) ? '0 : chip_inc;
    s1_ratio_q <= ratio_i;
    s1_if_q <= if_i;
  end

  assign chip_next_o = s1_chip_next_q;
  assign chip_wrap_o = s1_wrap_q;

  // Stage 1: high pieces of the phases, middle piece of the frequency, eighth-chip steps
  logic [CarrFreqW-1:0] s1_freq_now;
  logic [FreqMidW-1:0] s1_rate_mid;
  logic [ThetaHighW:0] theta_high_sum;
  logic [PhiMidW:0] phi_mid_sum;
  logic [3:0] phi_top_sum;
  logic [FreqMidW:0] freq_mid_sum;
  logic [3:0] steps;

  assign s1_freq_now = s1_state_q.freq[FreqExtW-1:CarrFreqExtW];
  assign s1_rate_mid = {
    {(FreqSplit - CarrRateW) {s1_state_q.rate[CarrRateW-1]}}, s1_state_q.rate[CarrRateW-1:LowW]
  };
  assign theta_high_sum = {1'b0, s1_state_q.theta[CarrPhaseW-1:LowW]}
                        + {1'b0, s1_freq_now[CarrFreqW-1:LowW]} + (ThetaHighW + 1)'(s1_theta_low_q[LowW]);
  assign phi_mid_sum = {1'b0, s1_state_q.phi[EighthLsb-1:LowW]}
                     + {1'b0, s1_step_high_q[EighthLsb-1:LowW]} + (PhiMidW + 1)'(s1_phi_low_q[LowW]);
  assign phi_top_sum = {1'b0, s1_state_q.phi[CodeFracW-1:EighthLsb]}
                     + {1'b0, s1_step_high_q[CodeFracW-1:EighthLsb]} + 4'(phi_mid_sum[PhiMidW]);
  assign freq_mid_sum = {1'b0, s1_state_q.freq[FreqSplit-1:LowW]}
                      + {1'b0, s1_rate_mid} + (FreqMidW + 1)'(s1_freq_low_q[LowW]);

  // The eighth-chip count moves by the top three bits of the step plus the carry into
  // them, which is the difference of the new and old counts without a subtracter
  assign steps = {1'b0, s1_step_high_q[CodeFracW-1:EighthLsb]} + 4'(phi_mid_sum[PhiMidW]);

  logic s2_valid_q;
  logic [SlotW-1:0] s2_slot_q;
  nco_state_t s2_state_q;
  logic [CarrPhaseW-1:0] s2_theta_q;
  logic signed [1:0] s2_cycle_step_q;
  logic [CodeFracW-1:0] s2_phi_q;
  logic s2_advance_q;
  logic [FreqSplit-1:0] s2_freq_low_q;
  logic s2_freq_carry_q;
  logic [3:0] s2_steps_q;
  logic [ChipW-1:0] s2_chip_next_q;
  logic s2_wrap_q;
  logic [CodeRatioW-1:0] s2_ratio_q;
  logic signed [CarrFreqW-1:0] s2_if_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= keep(s1_valid_q, s1_slot_q, kill_i, kill_slot_i);
    end
  end

  always_ff @(posedge clk_i) begin
    s2_slot_q <= s1_slot_q;
    s2_state_q <= s1_state_q;
    s2_theta_q <= {theta_high_sum[ThetaHighW-1:0], s1_theta_low_q[LowW-1:0]};
    // Upward wrap adds a cycle and downward wrap takes one away
    s2_cycle_step_q <= $signed(
        {1'b0, theta_high_sum[ThetaHighW]}
    ) - $signed(
        {1'b0, s1_freq_now[CarrFreqW-1]}
    );
    s2_phi_q <= {phi_top_sum[2:0], phi_mid_sum[PhiMidW-1:0], s1_phi_low_q[LowW-1:0]};
    s2_advance_q <= phi_top_sum[3];
    s2_freq_low_q <= {freq_mid_sum[FreqMidW-1:0], s1_freq_low_q[LowW-1:0]};
    s2_freq_carry_q <= freq_mid_sum[FreqMidW];
    s2_steps_q <= steps;
    s2_chip_next_q <= s1_chip_next_q;
    s2_wrap_q <= s1_wrap_q;
    s2_ratio_q <= s1_ratio_q;
    s2_if_q <= s1_if_q;
  end

  assign steps_o = s2_steps_q[StepW-1:0];
  assign chip_advance_o = s2_advance_q;

  // Stage 2: top piece of the frequency, apply an update, step the cycle count and
  // chip, low half of f - IF
  logic [FreqTopW-1:0] freq_top_sum;
  logic [FreqExtW-1:0] freq_next;
  logic signed [CarrRateW-1:0] rate_next;
  logic [CodeFreqW-1:0] code_freq_next;
  nco_state_t state_next;
  logic [HalfW:0] diff_low;

  assign freq_top_sum = s2_state_q.freq[FreqExtW-1:FreqSplit] + {FreqTopW{s2_state_q.rate[CarrRateW-1]}}
                      + FreqTopW'(s2_freq_carry_q);

  always_comb begin
    if (apply_i) begin
      freq_next = {apply_freq_i, {CarrFreqExtW{1'b0}}};
      rate_next = apply_rate_i;
      code_freq_next = apply_code_freq_i;
    end else begin
      freq_next = hold_i ? $unsigned(s2_state_q.freq) : {freq_top_sum, s2_freq_low_q};
      rate_next = s2_state_q.rate;
      code_freq_next = s2_state_q.code_freq;
    end

    state_next = s2_state_q;
    state_next.theta = s2_theta_q;
    state_next.cycles = s2_state_q.cycles + $unsigned(CarrCycleW'(s2_cycle_step_q));
    state_next.freq = $signed(freq_next);
    state_next.rate = rate_next;
    state_next.code_freq = code_freq_next;
    state_next.phi = s2_phi_q;
    if (s2_advance_q) begin
      state_next.chip = s2_chip_next_q;
      state_next.ve_epoch = s2_state_q.ve_epoch + EpochW'(s2_wrap_q);
    end
  end

  assign diff_low = {1'b0, freq_next[CarrFreqExtW+HalfW-1:CarrFreqExtW]} - {1'b0, s2_if_q[HalfW-1:0]};

  logic s3_valid_q;
  logic [SlotW-1:0] s3_slot_q;
  nco_state_t s3_state_q;
  logic [HalfW:0] s3_diff_low_q;
  logic [CodeRatioW-1:0] s3_ratio_q;
  logic [CarrFreqW-1:HalfW] s3_if_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= keep(s2_valid_q, s2_slot_q, kill_i, kill_slot_i);
    end
  end

  always_ff @(posedge clk_i) begin
    s3_slot_q <= s2_slot_q;
    s3_state_q <= state_next;
    s3_diff_low_q <= diff_low;
    s3_ratio_q <= s2_ratio_q;
    s3_if_high_q <= s2_if_q[CarrFreqW-1:HalfW];
  end

  assign state_o = s3_state_q;

  // Stage 3: high half of f - IF
  logic [HalfW:0] freq_high_ext, if_high_ext, diff_high;

  assign freq_high_ext = {
    s3_state_q.freq[FreqExtW-1], s3_state_q.freq[FreqExtW-1:CarrFreqExtW+HalfW]
  };
  assign if_high_ext = {s3_if_high_q[CarrFreqW-1], s3_if_high_q};
  assign diff_high = freq_high_ext - if_high_ext - (HalfW + 1)'(s3_diff_low_q[HalfW]);

  logic s4_valid_q;
  logic [SlotW-1:0] s4_slot_q;
  logic [DiffW-1:0] s4_diff_q;
  logic [CodeRatioW-1:0] s4_ratio_q;
  logic [CodeFreqW-1:0] s4_code_freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= keep(s3_valid_q, s3_slot_q, kill_i, kill_slot_i);
    end
  end

  always_ff @(posedge clk_i) begin
    s4_slot_q <= s3_slot_q;
    s4_diff_q <= {diff_high, s3_diff_low_q[HalfW-1:0]};
    s4_ratio_q <= s3_ratio_q;
    s4_code_freq_q <= s3_state_q.code_freq;
  end

  // Stage 4: products of the three pieces of f - IF (17, 17 and 15 bits, the last
  // signed) and the six nibbles of CODE_RATIO. Nibbles rather than bytes halve the
  // multiplier depth, which the full-chip build needs to meet the clock.
  localparam int unsigned RatioPartW = 4;
  localparam int unsigned RatioParts = CodeRatioW / RatioPartW;
  localparam int unsigned TopW = DiffW - 2 * PartW;

  logic [RatioParts-1:0][PartW+RatioPartW-1:0] prod0, prod1;
  logic [RatioParts-1:0][TopW+RatioPartW:0] prod2;

  always_comb begin
    for (int unsigned j = 0; j < RatioParts; j++) begin
      prod0[j] = (PartW + RatioPartW)'(s4_diff_q[PartW-1:0])
               * (PartW + RatioPartW)'(s4_ratio_q[j*RatioPartW+:RatioPartW]);
      prod1[j] = (PartW + RatioPartW)'(s4_diff_q[2*PartW-1:PartW])
               * (PartW + RatioPartW)'(s4_ratio_q[j*RatioPartW+:RatioPartW]);
      prod2[j] = $unsigned(
          (TopW + RatioPartW + 1)'($signed(
              s4_diff_q[DiffW-1:2*PartW]
          )) * (TopW + RatioPartW + 1)'($signed(
              {1'b0, s4_ratio_q[j*RatioPartW+:RatioPartW]}
          ))
      );
    end
  end

  logic s5_valid_q;
  logic [SlotW-1:0] s5_slot_q;
  logic [RatioParts-1:0][PartW+RatioPartW-1:0] s5_prod0_q, s5_prod1_q;
  logic [RatioParts-1:0][TopW+RatioPartW:0] s5_prod2_q;
  logic [CodeFreqW-1:0] s5_code_freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= keep(s4_valid_q, s4_slot_q, kill_i, kill_slot_i);
    end
  end

  always_ff @(posedge clk_i) begin
    s5_slot_q <= s4_slot_q;
    s5_prod0_q <= prod0;
    s5_prod1_q <= prod1;
    s5_prod2_q <= prod2;
    s5_code_freq_q <= s4_code_freq_q;
  end

  // Stage 5: three partial products
  localparam int unsigned PartFullW = PartW + CodeRatioW;
  localparam int unsigned TopFullW = TopW + CodeRatioW + 1;

  logic [PartFullW-1:0] part0, part1;
  logic signed [TopFullW-1:0] part2;

  // The products of the top piece are signed
  always_comb begin
    part0 = '0;
    part1 = '0;
    part2 = '0;
    for (int unsigned j = 0; j < RatioParts; j++) begin
      part0 += PartFullW'(s5_prod0_q[j]) << (j * RatioPartW);
      part1 += PartFullW'(s5_prod1_q[j]) << (j * RatioPartW);
      part2 += TopFullW'($signed(s5_prod2_q[j])) <<< (j * RatioPartW);
    end
  end

  logic s6_valid_q;
  logic [SlotW-1:0] s6_slot_q;
  logic [PartFullW-1:0] s6_part0_q, s6_part1_q;
  logic signed [TopFullW-1:0] s6_part2_q;
  logic [CodeFreqW-1:0] s6_code_freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= keep(s5_valid_q, s5_slot_q, kill_i, kill_slot_i);
    end
  end

  always_ff @(posedge clk_i) begin
    s6_slot_q <= s5_slot_q;
    s6_part0_q <= part0;
    s6_part1_q <= part1;
    s6_part2_q <= part2;
    s6_code_freq_q <= s5_code_freq_q;
  end

  // Stage 6: low 40 bits of CODE_FREQ << 30 plus the product. Bits below 30 are the
  // fraction that the shift drops, and only their carry goes on. The high bits are
  // summed here too, without that carry, so stage 7 only adds the carry.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ ProdLowW+1:0] sum_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ProdHighW-1:0] sum_high_part;

  assign sum_low = (ProdLowW + 2)'(s6_part0_q[ProdLowW-1:0])
                 + (ProdLowW + 2)'({s6_part1_q[ProdLowW-PartW-1:0], {PartW{1'b0}}})
                 + (ProdLowW + 2)'({s6_part2_q[ProdLowW-2*PartW-1:0], {(2 * PartW) {1'b0}}})
                 + (ProdLowW + 2)'({s6_code_freq_q[ProdLowW-31:0], 30'b0});
  assign sum_high_part = ProdHighW'(s6_part0_q[PartW+CodeRatioW-1])
                       + ProdHighW'(s6_part1_q[PartW+CodeRatioW-1:ProdLowW-PartW])
                       + ProdHighW'($unsigned(
      s6_part2_q >>> (ProdLowW - 2 * PartW)
  )) + ProdHighW'(s6_code_freq_q[CodeFreqW-1:ProdLowW-30]);

  logic s7_valid_q;
  logic [SlotW-1:0] s7_slot_q;
  logic [ProdHighW-1:0] s7_sum_high_part_q;
  logic [ProdLowW+1:30] s7_sum_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= keep(s6_valid_q, s6_slot_q, kill_i, kill_slot_i);
    end
  end

  always_ff @(posedge clk_i) begin
    s7_slot_q <= s6_slot_q;
    s7_sum_high_part_q <= sum_high_part;
    s7_sum_low_q <= sum_low[ProdLowW+1:30];
  end

  // Stage 7: carry of the low bits, fc = bits 77 to 30 of the sum
  logic [ProdHighW-1:0] sum_high;

  assign sum_high = s7_sum_high_part_q + ProdHighW'(s7_sum_low_q[ProdLowW+1:ProdLowW]);

  assign step_valid_o = keep(s7_valid_q, s7_slot_q, kill_i, kill_slot_i);
  assign step_slot_o = s7_slot_q;
  assign code_step_o = {sum_high, s7_sum_low_q[ProdLowW-1:30]};

  // Checks
  `LGN_ASSERT(StepsBoundA, s2_valid_q && !hold_i |-> s2_steps_q <= 4'd2)
  `LGN_ASSERT_KNOWN(ValidKnownA, {s1_valid_q, s2_valid_q, s3_valid_q, s4_valid_q, s5_valid_q,
                                  s6_valid_q, s7_valid_q})
  `LGN_ASSERT_KNOWN(ApplyKnownA, s2_valid_q ? apply_i : 1'b0)

endmodule
