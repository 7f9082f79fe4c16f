`include "lgn_assert.svh"

// Carrier and code NCO step of one channel pass, shared by the eight slots of a bank.
// A pass enters with the channel's state for sample n and leaves three cycles later
// with the state for sample n + 1, after any aiding command and NCO update of the pass.
// The code frequency of sample n + 1 depends on the carrier frequency of n + 1 through
// the aiding product, so we compute it during this pass and it reaches the context seven
// cycles after the read, just before the slot's next pass.
module lgn_nco
  import lgn_pkg::*;
  import lgn_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stage 0: context read, and the channel's pending update and aiding terms as stage 1
    // will see them
    input logic                             valid_i,
    input logic            [     SlotW-1:0] slot_i,
    input nco_state_t                       state_i,
    // The update's corrections and indices are the bank's
    /* verilator lint_off UNUSEDSIGNAL */
    input pending_update_t                  pend_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input aid_terms_t                       aid_i,
    input logic            [ CodeFreqW-1:0] code_step_i,
    input logic            [     ChipW-1:0] code_len_i,
    input logic            [CodeRatioW-1:0] ratio_i,
    input logic signed     [ CarrFreqW-1:0] if_i,

    // Passes of this slot in flight are dropped
    input logic             kill_i,
    input logic [SlotW-1:0] kill_slot_i,

    // Stage 1 inputs and results
    input  logic             aid_valid_i,
    output logic [ChipW-1:0] chip_next_o,
    output logic             chip_wrap_o,

    // Stage 2 inputs and results
    input  logic             hold_i,
    input  logic             apply_i,
    output logic [StepW-1:0] steps_o,
    output logic             chip_advance_o,

    // Stage 3 result: state for the next sample
    output nco_state_t state_o,

    // Stage 7 result: code frequency for the next sample, written to the context
    output logic                 step_valid_o,
    output logic [    SlotW-1:0] step_slot_o,
    output logic [CodeFreqW-1:0] code_step_o
);

  localparam int unsigned LowW = 20;
  localparam int unsigned ThetaHighW = CarrPhaseW - LowW;
  localparam int unsigned EighthLsb = CodeFracW - 3;
  localparam int unsigned PhiMidW = EighthLsb - LowW;
  localparam int unsigned FreqSplit = 37;
  localparam int unsigned FreqMidW = FreqSplit - LowW;
  localparam int unsigned FreqTopW = FreqExtW - FreqSplit;
  localparam int unsigned CandSplit = 28;
  localparam int unsigned CandHighW = FreqExtW - CandSplit;
  localparam int unsigned DiffLowW = CandSplit - CarrFreqExtW;
  localparam int unsigned DiffHighW = CarrFreqW - DiffLowW;
  localparam int unsigned DiffW = CarrFreqW + 1;
  localparam int unsigned PartW = 17;
  localparam int unsigned ProdLowW = 40;
  localparam int unsigned ProdHighW = CodeFreqW + 30 - ProdLowW;

  function automatic logic keep(logic valid, logic [SlotW-1:0] slot, logic kill,
                                logic [SlotW-1:0] kill_slot);
    return valid && !(kill && slot == kill_slot);
  endfunction

  typedef logic [FreqExtW-1:0] wide_t;

  // Carry-save add of three words, the carry word shifted up with cin in its LSB
  function automatic logic [1:0][FreqExtW-1:0] csa(wide_t a, wide_t b, wide_t c, logic cin);
    logic [FreqExtW-2:0] carry;
    carry = (a[FreqExtW-2:0] & b[FreqExtW-2:0]) | (a[FreqExtW-2:0] & c[FreqExtW-2:0])
          | (b[FreqExtW-2:0] & c[FreqExtW-2:0]);
    return {{carry, cin}, a ^ b ^ c};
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

  // Aiding term, and the loop terms F + R = freq + rate - A - Ra in carry-save form for an
  // aiding command that moves the aiding term
  logic [LowW:0] aid_low_sum;
  logic [1:0][FreqExtW-1:0] loop_part, loop_sum;
  wide_t freq_word, rate_word, aid_freq_word, aid_rate_word;

  assign aid_low_sum = {1'b0, state_i.aid_freq[LowW-1:0]} + {1'b0, state_i.aid_rate[LowW-1:0]};
  assign freq_word = $unsigned(state_i.freq);
  assign rate_word = $unsigned(FreqExtW'(state_i.rate));
  assign aid_freq_word = $unsigned(state_i.aid_freq);
  assign aid_rate_word = $unsigned(FreqExtW'(state_i.aid_rate));
  assign loop_part = csa(freq_word, rate_word, ~aid_freq_word, 1'b1);
  assign loop_sum = csa(loop_part[0], loop_part[1], ~aid_rate_word, 1'b1);

  logic s1_valid_q;
  logic [SlotW-1:0] s1_slot_q;
  nco_state_t s1_state_q;
  logic [CodeFreqW-1:LowW] s1_step_high_q;
  logic [LowW:0] s1_theta_low_q, s1_phi_low_q, s1_freq_low_q, s1_aid_low_q;
  logic [1:0][FreqExtW-1:0] s1_loop_q;
  logic [ChipW-1:0] s1_chip_next_q;
  logic s1_wrap_q;
  logic [CodeRatioW-1:0] s1_ratio_q;
  logic signed [CarrFreqW-1:0] s1_if_q;
  logic signed [CarrFreqW-1:0] s1_upd_freq_q;
  logic signed [CarrRateW-1:0] s1_upd_rate_q;
  logic [CodeFreqW-1:0] s1_upd_code_freq_q;
  aid_terms_t s1_aid_q;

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
    s1_aid_low_q <= aid_low_sum;
    s1_loop_q <= loop_sum;
    s1_wrap_q <= chip_inc == code_len_i;
    s1_chip_next_q <= (chip_inc == code_len_i) ? '0 : chip_inc;
    s1_ratio_q <= ratio_i;
    s1_if_q <= if_i;
    s1_upd_freq_q <= pend_i.carr_freq;
    s1_upd_rate_q <= pend_i.carr_rate;
    s1_upd_code_freq_q <= pend_i.code_freq;
    s1_aid_q <= aid_i;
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
    {(FreqSplit - TotalRateW) {s1_state_q.rate[TotalRateW-1]}}, s1_state_q.rate[TotalRateW-1:LowW]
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

  // Aiding term of the next sample, middle piece
  logic [FreqMidW-1:0] s1_aid_rate_mid;
  logic [  FreqMidW:0] aid_mid_sum;

  assign s1_aid_rate_mid = {
    {(FreqSplit - AidRateW) {s1_state_q.aid_rate[AidRateW-1]}}, s1_state_q.aid_rate[AidRateW-1:LowW]
  };
  assign aid_mid_sum = {1'b0, s1_state_q.aid_freq[FreqSplit-1:LowW]}
                     + {1'b0, s1_aid_rate_mid} + (FreqMidW + 1)'(s1_aid_low_q[LowW]);

  // Replacement frequencies, low pieces. An update gives (carr_freq << 10) plus the aiding
  // term of the next sample, which is A + Ra, or the new term when the pass takes an
  // aiding command. Both sums are formed, so that the command only selects in stage 2.
  // An aiding command from on to on gives F + R plus the new term.
  wide_t upd_base, aid_term, aid_new, state_aid_freq, state_aid_rate;
  logic [1:0][FreqExtW-1:0] upd_part, move_part;
  logic [CandSplit:0] upd_low, upd_aid_low, move_low;

  assign upd_base = {s1_upd_freq_q, {CarrFreqExtW{1'b0}}};
  assign aid_term = $unsigned(FreqExtW'($signed({s1_aid_q.freq, {CarrFreqExtW{1'b0}}})));
  assign aid_new = s1_aid_q.on ? aid_term : '0;
  assign state_aid_freq = $unsigned(s1_state_q.aid_freq);
  assign state_aid_rate = $unsigned(FreqExtW'(s1_state_q.aid_rate));
  assign upd_part = csa(upd_base, state_aid_freq, state_aid_rate, 1'b0);
  assign move_part = csa(s1_loop_q[0], s1_loop_q[1], aid_new, 1'b0);
  assign upd_low = {1'b0, upd_part[0][CandSplit-1:0]} + {1'b0, upd_part[1][CandSplit-1:0]};
  assign upd_aid_low = {1'b0, upd_base[CandSplit-1:0]} + {1'b0, aid_new[CandSplit-1:0]};
  assign move_low = {1'b0, move_part[0][CandSplit-1:0]} + {1'b0, move_part[1][CandSplit-1:0]};

  // Replacement total rates: carr_rate + Ra of the next sample, or R + rate = (R + Ra) - Ra
  // + rate for a move of the aiding term
  typedef logic [TotalRateW-1:0] total_rate_t;

  total_rate_t aid_rate_new, upd_rate_aid;

  assign aid_rate_new = s1_aid_q.on ? $unsigned(TotalRateW'(s1_aid_q.rate)) : '0;
  assign upd_rate_aid = aid_valid_i ? aid_rate_new : $unsigned(TotalRateW'(s1_state_q.aid_rate));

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
  logic [FreqSplit-1:0] s2_aid_low_q;
  logic s2_aid_carry_q;
  logic [CandSplit-1:0] s2_upd_low_q, s2_upd_aid_low_q, s2_move_low_q;
  logic s2_upd_carry_q, s2_upd_aid_carry_q, s2_move_carry_q;
  logic [1:0][CandHighW-1:0] s2_upd_high_q, s2_upd_aid_high_q, s2_move_high_q;
  logic  s2_aid_valid_q;
  logic  s2_aid_on_q;
  wide_t s2_aid_new_q;
  total_rate_t s2_aid_rate_new_q, s2_upd_rate_q, s2_upd_rate_aid_q;
  logic [CodeFreqW-1:0] s2_code_freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= keep(s1_valid_q, s1_slot_q, kill_i, kill_slot_i);
    end
  end

  always_ff @(posedge clk_i) begin
    s2_aid_low_q <= {aid_mid_sum[FreqMidW-1:0], s1_aid_low_q[LowW-1:0]};
    s2_aid_carry_q <= aid_mid_sum[FreqMidW];
    s2_upd_low_q <= upd_low[CandSplit-1:0];
    s2_upd_carry_q <= upd_low[CandSplit];
    s2_upd_high_q <= {upd_part[1][FreqExtW-1:CandSplit], upd_part[0][FreqExtW-1:CandSplit]};
    s2_upd_aid_low_q <= upd_aid_low[CandSplit-1:0];
    s2_upd_aid_carry_q <= upd_aid_low[CandSplit];
    s2_upd_aid_high_q <= {upd_base[FreqExtW-1:CandSplit], aid_new[FreqExtW-1:CandSplit]};
    s2_move_low_q <= move_low[CandSplit-1:0];
    s2_move_carry_q <= move_low[CandSplit];
    s2_move_high_q <= {move_part[1][FreqExtW-1:CandSplit], move_part[0][FreqExtW-1:CandSplit]};
    s2_aid_valid_q <= aid_valid_i;
    s2_aid_on_q <= s1_aid_q.on;
    s2_aid_new_q <= aid_new;
    s2_aid_rate_new_q <= aid_rate_new;
    s2_upd_rate_q <= $unsigned(TotalRateW'(s1_upd_rate_q));
    s2_upd_rate_aid_q <= upd_rate_aid;
    s2_code_freq_q <= s1_upd_code_freq_q;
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

  // Stage 2: top pieces, aiding command and update, cycle count and chip, low piece of
  // f - IF
  logic [FreqTopW-1:0] freq_top_sum, aid_top_sum;
  logic [CandHighW-1:0] upd_high, upd_aid_high, move_high;
  logic take_aid, move_aid, aid_on_next;
  wide_t freq_adv, aid_adv, upd_freq, move_freq, freq_next;
  logic [CandSplit-1:CarrFreqExtW] freq_low_next;
  total_rate_t rate_next;
  logic [CodeFreqW-1:0] code_freq_next;
  nco_state_t state_next;
  logic [DiffLowW:0] diff_low;

  assign freq_top_sum = s2_state_q.freq[FreqExtW-1:FreqSplit] + {FreqTopW{s2_state_q.rate[TotalRateW-1]}}
                      + FreqTopW'(s2_freq_carry_q);
  assign aid_top_sum = s2_state_q.aid_freq[FreqExtW-1:FreqSplit]
                     + {FreqTopW{s2_state_q.aid_rate[AidRateW-1]}} + FreqTopW'(s2_aid_carry_q);
  assign upd_high = s2_upd_high_q[0] + s2_upd_high_q[1] + CandHighW'(s2_upd_carry_q);
  assign upd_aid_high = s2_upd_aid_high_q[0] + s2_upd_aid_high_q[1] + CandHighW'(s2_upd_aid_carry_q);
  assign move_high = s2_move_high_q[0] + s2_move_high_q[1] + CandHighW'(s2_move_carry_q);

  assign freq_adv = {freq_top_sum, s2_freq_low_q};
  assign aid_adv = {aid_top_sum, s2_aid_low_q};
  assign upd_freq = s2_aid_valid_q ? {upd_aid_high, s2_upd_aid_low_q} : {upd_high, s2_upd_low_q};
  assign move_freq = {move_high, s2_move_low_q};

  assign take_aid = s2_aid_valid_q && !hold_i;
  assign move_aid = take_aid && s2_state_q.aid_on && s2_aid_on_q;
  assign aid_on_next = take_aid ? s2_aid_on_q : s2_state_q.aid_on;

  // The low piece is picked from registers alone, ahead of the f - IF subtraction
  always_comb begin
    if (hold_i) begin
      freq_next = $unsigned(s2_state_q.freq);
      freq_low_next = s2_state_q.freq[CandSplit-1:CarrFreqExtW];
    end else if (apply_i) begin
      freq_next = upd_freq;
      freq_low_next = s2_aid_valid_q ? s2_upd_aid_low_q[CandSplit-1:CarrFreqExtW]
                                     : s2_upd_low_q[CandSplit-1:CarrFreqExtW];
    end else if (move_aid) begin
      freq_next = move_freq;
      freq_low_next = s2_move_low_q[CandSplit-1:CarrFreqExtW];
    end else begin
      freq_next = freq_adv;
      freq_low_next = s2_freq_low_q[CandSplit-1:CarrFreqExtW];
    end

    if (!hold_i && apply_i) begin
      rate_next = s2_upd_rate_q + s2_upd_rate_aid_q;
      code_freq_next = s2_code_freq_q;
    end else if (move_aid) begin
      rate_next = $unsigned(s2_state_q.rate) - $unsigned(TotalRateW'(s2_state_q.aid_rate)) +
          s2_aid_rate_new_q;
      code_freq_next = s2_state_q.code_freq;
    end else begin
      rate_next = $unsigned(s2_state_q.rate);
      code_freq_next = s2_state_q.code_freq;
    end

    state_next = s2_state_q;
    state_next.theta = s2_theta_q;
    state_next.cycles = s2_state_q.cycles + $unsigned(CarrCycleW'(s2_cycle_step_q));
    state_next.freq = $signed(freq_next);
    state_next.rate = $signed(rate_next);
    state_next.code_freq = code_freq_next;
    state_next.aid_on = aid_on_next;
    if (take_aid) begin
      state_next.aid_freq = $signed(s2_aid_new_q);
      state_next.aid_rate = $signed(s2_aid_rate_new_q[AidRateW-1:0]);
    end else if (!hold_i) begin
      state_next.aid_freq = $signed(aid_adv);
    end
    state_next.phi = s2_phi_q;
    if (s2_advance_q) begin
      state_next.chip = s2_chip_next_q;
      state_next.ve_epoch = s2_state_q.ve_epoch + EpochW'(s2_wrap_q);
    end
  end

  assign diff_low = {1'b0, freq_low_next[CandSplit-1:CarrFreqExtW]} - {1'b0, s2_if_q[DiffLowW-1:0]};

  logic s3_valid_q;
  logic [SlotW-1:0] s3_slot_q;
  nco_state_t s3_state_q;
  logic [DiffLowW:0] s3_diff_low_q;
  logic [CodeRatioW-1:0] s3_ratio_q;
  logic [CarrFreqW-1:DiffLowW] s3_if_high_q;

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
    s3_if_high_q <= s2_if_q[CarrFreqW-1:DiffLowW];
  end

  assign state_o = s3_state_q;

  // Stage 3: high piece of f - IF
  logic [DiffHighW:0] freq_high_ext, if_high_ext, diff_high;

  assign freq_high_ext = {s3_state_q.freq[FreqExtW-1], s3_state_q.freq[FreqExtW-1:CandSplit]};
  assign if_high_ext = {s3_if_high_q[CarrFreqW-1], s3_if_high_q};
  assign diff_high = freq_high_ext - if_high_ext - (DiffHighW + 1)'(s3_diff_low_q[DiffLowW]);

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
    s4_diff_q <= {diff_high, s3_diff_low_q[DiffLowW-1:0]};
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
