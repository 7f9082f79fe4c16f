// Arithmetic pipeline of the gain unit. Every operation takes seven stages,
// so results leave in order, one per cycle at most, and the register file
// needs one write port. The fused multiply-add and the table functions
// (log2, exp2, reciprocal and reciprocal-root seeds, PIF correction) share
// the final normalizer, and the comparisons and conversions ride beside it.
`include "lgn_assert.svh"

module lgn_gain_fpu
  import lgn_track_pkg::*;
  import lgn_gain_pkg::*;
  import lgn_gain_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                in_valid_i,
    input op_t                 in_op_i,
    input logic [OperandW-1:0] in_dst_i,
    input gfloat_t             in_a_i,
    input gfloat_t             in_b_i,
    input gfloat_t             in_c_i,
    input logic                in_neg_p_i,
    input logic                in_neg_c_i,
    input form_t               in_form_i,

    output logic                out_valid_o,
    output logic [OperandW-1:0] out_dst_o,
    output gfloat_t             out_value_o,
    output logic [31:0]         out_word_o
);

  localparam int unsigned ProdW = 2 * MantW;
  localparam int unsigned WorkW = ProdW + 2;
  localparam int unsigned HalfW = WorkW / 2;
  localparam int unsigned WideExpW = ExpW + 2;
  localparam int unsigned FracW = 18;
  localparam int unsigned TableW = 25;
  localparam int unsigned FixW = 36;
  localparam int unsigned PartW = MantW + 8;
  localparam int unsigned IndexW = 6;
  localparam int unsigned ShiftW = 6;


  typedef logic signed [WideExpW-1:0] wide_exp_t;

  // Exponent of a full-scale working value that normalizes to the largest float
  localparam wide_exp_t ExpSaturate = wide_exp_t'(ExpMax - int'(WorkW - MantW));

  // Value mag 2^expo before normalization
  typedef struct packed {
    logic sign;
    logic [WorkW-1:0] mag;
    wide_exp_t expo;
  } pre_float_t;

  // Common fields of every stage
  typedef struct packed {
    op_t op;
    logic [OperandW-1:0] dst;
  } tag_t;

  // Rounding conversion to an unsigned word: the mantissa is shifted right by
  // shift, with the last bit shifted out as the round bit
  typedef struct packed {
    logic zero;
    logic saturate;
    logic [ShiftW-1:0] shift;
    logic [5:0] expo_field;
    logic [31:0] limit;
  } round_plan_t;

  function automatic logic is_table_op(op_t op);
    return op inside {UopLog, UopExp, UopRcpSeed, UopRsqSeed, UopCorr};
  endfunction

  function automatic logic is_word_op(op_t op);
    return op inside {UopCmpLe, UopToInt, UopToLog, UopToGain, UopToHz, UopToReal};
  endfunction

  // Magnitude of a float in fixed point with 24 fraction bits, saturating at 2^11
  function automatic logic [FixW-1:0] fixed24_mag(logic signed [ExpW-1:0] expo,
                                                  logic [MantW-1:0] mant);
    logic [FixW-1:0] mag;
    int shift;
    mag = '0;
    shift = int'(expo) + 24;
    if (mant == '0) begin
      mag = '0;
    end else if (shift >= int'(FixW - MantW - 1)) begin
      mag = {1'b0, {(FixW - 1) {1'b1}}};
    end else if (shift >= 0) begin
      mag = FixW'(mant) << shift;
    end else if (shift > -int'(MantW)) begin
      mag = FixW'(mant) >> (-shift);
    end
    return mag;
  endfunction

  // Plan of round(value 2^scale), saturating at 2^width - 1
  function automatic round_plan_t plan_round(gfloat_t value, int scale, int width);
    round_plan_t plan;
    int shift;
    plan = '0;
    plan.limit = (32'd1 << width) - 1;
    shift = int'(value.expo) + scale;
    plan.zero = value.mant == '0 || value.sign || shift < -int'(MantW);
    plan.saturate = !plan.zero && shift >= 0;
    plan.shift = (shift < 0 && shift >= -int'(MantW)) ? ShiftW'(unsigned'(-shift)) : '0;
    return plan;
  endfunction

  // Stage 1: operands
  typedef struct packed {
    tag_t tag;
    gfloat_t a;
    gfloat_t b;
    gfloat_t c;
    logic neg_p;
    logic neg_c;
    form_t form;
  } stage1_t;

  logic s1_valid_q;
  stage1_t s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q <= '0;
    end else begin
      s1_valid_q <= in_valid_i;
      if (in_valid_i) begin
        s1_q <= '{
            tag: '{op: in_op_i, dst: in_dst_i},
            a: in_a_i,
            b: in_b_i,
            c: in_c_i,
            neg_p: in_neg_p_i,
            neg_c: in_neg_c_i,
            form: in_form_i
        };
      end
    end
  end

  // Stage 2: partial products, table addresses, comparisons and conversion plans
  typedef struct packed {
    tag_t tag;
    logic [PartW-1:0] part0;
    logic [PartW-1:0] part1;
    logic [PartW-1:0] part2;
    wide_exp_t pexp;
    logic psign;
    logic pzero;
    gfloat_t c;
    logic [IndexW-1:0] index;
    logic [FracW-1:0] frac;
    logic odd;
    logic special;
    wide_exp_t texp;
    logic signed [WideExpW-1:0] log_int;
    form_t form;
    gfloat_t value;
    logic signed [FixW-1:0] fixed;
    logic compare;
    round_plan_t plan;
  } stage2_t;

  logic s2_valid_q;
  stage2_t s2_q, s2_d;

  always_comb begin
    logic signed [FixW-1:0] fixed;
    logic signed [WideExpW-1:0] k;
    logic [FixW-1:0] mag;
    logic corr_low, corr_high;
    gfloat_t abs_a, abs_b;
    int x_raw;
    abs_a = s1_q.a;
    abs_b = s1_q.b;
    k = '0;
    corr_low = 1'b0;
    corr_high = 1'b0;
    s2_d = '0;
    s2_d.tag = s1_q.tag;
    mag = fixed24_mag(s1_q.a.expo, s1_q.a.mant);
    fixed = s1_q.a.sign ? -$signed(mag) : $signed(mag);

    // Multiply-add
    s2_d.part0 = PartW'(s1_q.a.mant) * PartW'(s1_q.b.mant[7:0]);
    s2_d.part1 = PartW'(s1_q.a.mant) * PartW'(s1_q.b.mant[15:8]);
    s2_d.part2 = PartW'(s1_q.a.mant) * PartW'(s1_q.b.mant[23:16]);
    s2_d.pexp = wide_exp_t'(s1_q.a.expo) + wide_exp_t'(s1_q.b.expo);
    s2_d.psign = s1_q.a.sign ^ s1_q.b.sign ^ s1_q.neg_p;
    s2_d.pzero = s1_q.a.mant == '0 || s1_q.b.mant == '0;
    s2_d.c = '{sign: s1_q.c.sign ^ s1_q.neg_c, expo: s1_q.c.expo, mant: s1_q.c.mant};

    // Table functions
    s2_d.index = IndexW'(s1_q.a.mant[22:17]);
    s2_d.frac = {s1_q.a.mant[16:0], 1'b0};
    s2_d.special = s1_q.a.mant == '0;
    s2_d.form = s1_q.form;
    case (s1_q.tag.op)
      UopLog: begin
        // log2 = expo + 23 + log2(mant / 2^23)
        s2_d.log_int = wide_exp_t'(s1_q.a.expo) + wide_exp_t'(23);
      end
      UopExp: begin
        // The exponent and the range test follow in stage 3 from the
        // registered fixed point, because after the shift and the negation
        // they miss the clock here.
        s2_d.index = IndexW'(fixed[23:18]);
        s2_d.frac = fixed[17:0];
        s2_d.odd = fixed >= 0;
      end
      UopRcpSeed: s2_d.texp = -wide_exp_t'(s1_q.a.expo) - wide_exp_t'(47);
      UopRsqSeed: begin
        k = wide_exp_t'(s1_q.a.expo) + wide_exp_t'(23);
        s2_d.odd = unsigned'(k[0]);
        s2_d.texp = -(k >>> 1) - wide_exp_t'(24);
      end
      UopCorr: begin
        // Entry (x + 10) 8 of the table, from the top bits of x 2^24. We
        // test the range (x below -10, x from -2.5 up) on the magnitude,
        // because the negation and the offset in series miss the clock.
        corr_low = s1_q.a.sign && mag > (FixW'(unsigned'(80)) << 21);
        corr_high = !s1_q.a.sign || mag <= (FixW'(81 - CorrEntries) << 21);
        s2_d.texp = -wide_exp_t'(CorrFrac);
        s2_d.special = 1'b0;
        if (corr_low) begin
          s2_d.index = '0;
          s2_d.frac = '0;
        end else if (corr_high) begin
          s2_d.index = IndexW'(CorrEntries - 2);
          s2_d.frac = '1;
        end else begin
          s2_d.index = unsigned'(fixed[26:21]) + IndexW'(unsigned'(80));
          s2_d.frac = fixed[20:3];
        end
      end
      default: ;
    endcase

    // Comparisons and conversion plans
    abs_a.sign = 1'b0;
    abs_b.sign = 1'b0;
    s2_d.value = s1_q.a;
    s2_d.fixed = fixed;
    if (s1_q.tag.op == UopMax) s2_d.value = float_less(s1_q.a, s1_q.b) ? s1_q.b : s1_q.a;
    if (s1_q.tag.op == UopMin) s2_d.value = float_less(s1_q.a, s1_q.b) ? s1_q.a : s1_q.b;
    s2_d.compare = !float_less(abs_b, abs_a);
    x_raw = -int'(s1_q.a.expo) - 24;
    if (s1_q.tag.op == UopToHz) begin
      s2_d.plan = plan_round(s1_q.a, HzFrac, HzW);
    end else if (x_raw < 0) begin
      s2_d.plan = plan_round(s1_q.a, 16, GainMantW);
    end else if (x_raw > 63) begin
      s2_d.plan = plan_round(s1_q.a, 79, GainMantW);
      s2_d.plan.expo_field = 6'd63;
    end else begin
      s2_d.plan = plan_round(s1_q.a, 16 + x_raw, GainMantW);
      s2_d.plan.expo_field = 6'(unsigned'(x_raw));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) s2_q <= s2_d;
    end
  end

  // Stage 3: product, table reads and words
  typedef struct packed {
    tag_t tag;
    logic [ProdW-1:0] prod;
    wide_exp_t pexp;
    logic psign;
    gfloat_t c;
    logic [TableW-1:0] base;
    logic signed [StepW-1:0] step;
    logic [FracW-1:0] frac;
    logic odd;
    logic special;
    wide_exp_t texp;
    logic signed [WideExpW-1:0] log_int;
    gfloat_t value;
    logic [MantW:0] shifted;
    round_plan_t plan;
    logic [31:0] word;
  } stage3_t;

  logic s3_valid_q;
  stage3_t s3_q, s3_d;

  typedef struct packed {
    logic [TableW-1:0] base;
    logic [StepW-1:0] step;
  } entry_t;

  function automatic entry_t table_entry(op_t op, form_t form, logic odd,
                                         logic [IndexW-1:0] index);
    case (op)
      UopLog: return '{Log2Base[index], Log2Step[index]};
      UopExp: return '{Exp2Base[index], Exp2Step[index]};
      UopRcpSeed: return '{RcpBase[index], RcpStep[index]};
      UopRsqSeed: begin
        if (odd) return '{RsqOddBase[index], RsqOddStep[index]};
        return '{RsqEvenBase[index], RsqEvenStep[index]};
      end
      default: begin
        case (form)
          FormPll1: return '{TableW'(CorrPll1Base[index]), CorrPll1Step[index]};
          FormPll2: return '{TableW'(CorrPll2Base[index]), CorrPll2Step[index]};
          FormPll3: return '{TableW'(CorrPll3Base[index]), CorrPll3Step[index]};
          FormFll1: return '{TableW'(CorrFll1Base[index]), CorrFll1Step[index]};
          FormFll2: return '{TableW'(CorrFll2Base[index]), CorrFll2Step[index]};
          default: return '0;
        endcase
      end
    endcase
  endfunction

  always_comb begin
    entry_t entry;
    s3_d = '0;
    s3_d.tag = s2_q.tag;
    s3_d.prod = s2_q.pzero ? '0 : ProdW'(s2_q.part0) + (ProdW'(s2_q.part1) << 8) +
                                  (ProdW'(s2_q.part2) << 16);
    s3_d.pexp = s2_q.pexp;
    s3_d.psign = s2_q.psign;
    s3_d.c = s2_q.c;
    entry = table_entry(s2_q.tag.op, s2_q.form, s2_q.odd, s2_q.index);
    s3_d.base = entry.base;
    s3_d.step = $signed(entry.step);
    s3_d.frac = s2_q.frac;
    s3_d.odd = s2_q.odd;
    s3_d.special = s2_q.special;
    s3_d.texp = s2_q.texp;
    if (s2_q.tag.op == UopExp) begin
      s3_d.texp = wide_exp_t'(s2_q.fixed >>> 24) - wide_exp_t'(23);
      s3_d.special = s2_q.fixed >= $signed(FixW'(ExpMax - 24) <<< 24) ||
                     s2_q.fixed < -$signed(FixW'(ExpMax) <<< 24);
    end
    s3_d.log_int = s2_q.log_int;
    s3_d.value = s2_q.value;
    s3_d.plan = s2_q.plan;
    s3_d.shifted = {s2_q.value.mant, 1'b0} >> s2_q.plan.shift;

    // Words finished here
    case (s2_q.tag.op)
      UopCmpLe: s3_d.word = 32'(s2_q.compare);
      UopToInt: begin
        if (s2_q.value.sign || s2_q.value.mant == '0 || s2_q.fixed < $signed(FixW'(1) <<< 24)) begin
          s3_d.word = 32'd1;
        end else if (s2_q.fixed >= $signed(FixW'(MaxInterval) <<< 24)) begin
          s3_d.word = MaxInterval;
        end else begin
          s3_d.word = 32'(unsigned'(s2_q.fixed >>> 24));
        end
      end
      UopToLog: begin
        // Floor to 2^-8, saturated to 16 bits
        if (s2_q.fixed >= $signed(FixW'(1) <<< (LogW - 1 + 16))) begin
          s3_d.word = 32'(16'h7FFF);
        end else if (s2_q.fixed < -$signed(FixW'(1) <<< (LogW - 1 + 16))) begin
          s3_d.word = 32'(16'h8000);
        end else begin
          s3_d.word = 32'(LogW'(unsigned'(s2_q.fixed >>> 16)));
        end
      end
      UopToReal: begin
        if (s2_q.value.mant == '0 || int'(s2_q.value.expo) + 8 < -128) begin
          s3_d.word = '0;
        end else if (int'(s2_q.value.expo) + 8 > 127) begin
          s3_d.word = 32'(24'h7F_FFFF);
        end else begin
          s3_d.word = 32'({8'(int'(s2_q.value.expo) + 8), s2_q.value.mant[23:8]});
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) s3_q <= s3_d;
    end
  end

  // Stage 4: alignment of the addend, interpolation product, rounded words
  typedef struct packed {
    tag_t tag;
    logic [WorkW-1:0] major;
    logic [WorkW-1:0] minor;
    logic major_sign;
    logic minor_sign;
    wide_exp_t expo;
    logic [TableW-1:0] base;
    logic signed [StepW+FracW:0] product;
    logic odd;
    logic special;
    wide_exp_t texp;
    logic signed [WideExpW-1:0] log_int;
    gfloat_t value;
    logic [31:0] word;
  } stage4_t;

  logic s4_valid_q;
  stage4_t s4_q, s4_d;

  always_comb begin
    logic [WorkW-1:0] prod, addend;
    wide_exp_t prod_exp, add_exp, diff;
    logic prod_zero, add_zero, prod_first;
    logic [MantW:0] rounded;
    s4_d = '0;
    s4_d.tag = s3_q.tag;
    prod = WorkW'(s3_q.prod);
    addend = WorkW'(s3_q.c.mant) << MantW;
    prod_exp = s3_q.pexp;
    add_exp = wide_exp_t'(s3_q.c.expo) - wide_exp_t'(MantW);
    prod_zero = s3_q.prod == '0;
    add_zero = s3_q.c.mant == '0;
    prod_first = add_zero || (!prod_zero && prod_exp >= add_exp);
    diff = prod_first ? prod_exp - add_exp : add_exp - prod_exp;
    s4_d.major = prod_first ? prod : addend;
    s4_d.minor = prod_first ? addend : prod;
    s4_d.major_sign = prod_first ? s3_q.psign : s3_q.c.sign;
    s4_d.minor_sign = prod_first ? s3_q.c.sign : s3_q.psign;
    s4_d.expo = prod_first ? prod_exp : add_exp;
    if ((prod_first ? add_zero : prod_zero) || diff >= wide_exp_t'(WorkW)) begin
      s4_d.minor = '0;
    end else begin
      s4_d.minor = s4_d.minor >> diff;
    end

    s4_d.base = s3_q.base;
    s4_d.product = (StepW + FracW + 1)'(s3_q.step) *
                   (StepW + FracW + 1)'($signed({1'b0, s3_q.frac}));
    s4_d.odd = s3_q.odd;
    s4_d.special = s3_q.special;
    s4_d.texp = s3_q.texp;
    s4_d.log_int = s3_q.log_int;
    s4_d.value = s3_q.value;

    s4_d.word = s3_q.word;
    rounded = (s3_q.shifted >> 1) + (MantW + 1)'(s3_q.shifted[0]);
    if (s3_q.tag.op == UopToGain || s3_q.tag.op == UopToHz) begin
      if (s3_q.plan.zero) begin
        s4_d.word = '0;
      end else if (s3_q.plan.saturate || 32'(rounded) > s3_q.plan.limit) begin
        s4_d.word = s3_q.plan.limit;
      end else begin
        s4_d.word = 32'(rounded);
      end
      if (s3_q.tag.op == UopToGain && !s3_q.plan.zero) begin
        s4_d.word[GainWordW-1:GainMantW] = s3_q.plan.expo_field;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_q <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      if (s3_valid_q) s4_q <= s4_d;
    end
  end

  // Stage 5: sum, interpolated table value, loads. The sum is split into
  // halves with carry select, because a ripple over 50 bits misses the clock.
  logic s5_valid_q;
  tag_t s5_tag_q;
  pre_float_t s5_pre_q;
  logic [31:0] s5_word_q;

  function automatic logic [WorkW:0] add_select(logic [WorkW-1:0] a, logic [WorkW-1:0] b,
                                                logic carry_in);
    logic [HalfW:0] low;
    logic [HalfW:0] high0, high1;
    low = {1'b0, a[HalfW-1:0]} + {1'b0, b[HalfW-1:0]} + (HalfW + 1)'(carry_in);
    high0 = {1'b0, a[WorkW-1:HalfW]} + {1'b0, b[WorkW-1:HalfW]};
    high1 = {1'b0, a[WorkW-1:HalfW]} + {1'b0, b[WorkW-1:HalfW]} + (HalfW + 1)'(1'b1);
    return {low[HalfW] ? high1 : high0, low[HalfW-1:0]};
  endfunction

  pre_float_t sum_pre, table_pre;

  always_comb begin
    logic [WorkW:0] forward;
    logic [WorkW-1:0] sum, backward;
    sum = WorkW'(add_select(s4_q.major, s4_q.minor, 1'b0));
    forward = add_select(s4_q.major, ~s4_q.minor, 1'b1);
    backward = WorkW'(add_select(s4_q.minor, ~s4_q.major, 1'b1));
    sum_pre = '0;
    sum_pre.expo = s4_q.expo;
    if (s4_q.major_sign == s4_q.minor_sign) begin
      sum_pre.mag = sum;
      sum_pre.sign = s4_q.major_sign;
    end else if (forward[WorkW]) begin
      sum_pre.mag = forward[WorkW-1:0];
      sum_pre.sign = s4_q.major_sign;
    end else begin
      sum_pre.mag = backward;
      sum_pre.sign = s4_q.minor_sign;
    end
  end

  always_comb begin
    logic signed [FixW-1:0] interp;
    logic signed [FixW-1:0] total;
    total = '0;
    table_pre = '0;
    interp = $signed(FixW'(s4_q.base)) + FixW'(s4_q.product >>> FracW);
    table_pre.mag = WorkW'(interp[TableW:0]);
    table_pre.expo = s4_q.texp;
    case (s4_q.tag.op)
      UopLog: begin
        // The magnitude of a negative log is taken as the ones' complement,
        // 2^-24 short of exact, to keep an adder out of this stage
        total = (FixW'(s4_q.log_int) <<< 24) + interp;
        table_pre.sign = total < 0;
        table_pre.mag = WorkW'(unsigned'(total < 0 ? ~total : total));
        table_pre.expo = -wide_exp_t'(24);
        if (s4_q.special) begin
          table_pre.sign = 1'b1;
          table_pre.mag = WorkW'(1) << 9;
          table_pre.expo = '0;
        end
      end
      UopExp: begin
        // Out of range: the largest value above, zero below
        if (s4_q.special) begin
          table_pre.mag = s4_q.odd ? {WorkW{1'b1}} : '0;
          table_pre.expo = s4_q.odd ? ExpSaturate : wide_exp_t'(0);
        end
      end
      UopRcpSeed: begin
        if (s4_q.special) begin
          table_pre.mag = {WorkW{1'b1}};
          table_pre.expo = ExpSaturate;
        end
      end
      UopRsqSeed: if (s4_q.special) table_pre.mag = '0;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s5_tag_q <= '0;
      s5_pre_q <= '0;
      s5_word_q <= '0;
    end else begin
      s5_valid_q <= s4_valid_q;
      if (s4_valid_q) begin
        s5_tag_q <= s4_q.tag;
        if (s4_q.tag.op == UopFma) begin
          s5_pre_q <= sum_pre;
        end else if (is_table_op(s4_q.tag.op)) begin
          s5_pre_q <= table_pre;
        end else begin
          s5_pre_q <= '{sign: s4_q.value.sign, mag: WorkW'(s4_q.value.mant),
                        expo: wide_exp_t'(s4_q.value.expo)};
        end
        s5_word_q <= s4_q.word;
      end
    end
  end

  // Stage 6: leading zeros
  logic s6_valid_q;
  tag_t s6_tag_q;
  pre_float_t s6_pre_q;
  logic [5:0] s6_zeros_q;
  logic [31:0] s6_word_q;

  logic [5:0] zeros;

  always_comb begin
    zeros = 6'(WorkW);
    for (int unsigned i = 0; i < WorkW; i++) begin
      if (s5_pre_q.mag[i]) zeros = 6'(WorkW - 1 - i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
      s6_tag_q <= '0;
      s6_pre_q <= '0;
      s6_zeros_q <= '0;
      s6_word_q <= '0;
    end else begin
      s6_valid_q <= s5_valid_q;
      if (s5_valid_q) begin
        s6_tag_q <= s5_tag_q;
        s6_pre_q <= s5_pre_q;
        s6_zeros_q <= zeros;
        s6_word_q <= s5_word_q;
      end
    end
  end

  // Stage 7: normalize and round to nearest
  gfloat_t norm;

  always_comb begin
    logic [WorkW-1:0] shifted;
    logic [MantW:0] rounded;
    logic signed [WideExpW+1:0] expo;
    shifted = s6_pre_q.mag << s6_zeros_q;
    rounded = {1'b0, shifted[WorkW-1-:MantW]} + (MantW + 1)'(shifted[WorkW-1-MantW]);
    expo = (WideExpW + 2)'(s6_pre_q.expo) + $signed((WideExpW + 2)'(WorkW - MantW)) -
           $signed((WideExpW + 2)'(s6_zeros_q));
    if (rounded[MantW]) begin
      rounded = rounded >> 1;
      expo = expo + $signed((WideExpW + 2)'(1));
    end
    norm = '{sign: s6_pre_q.sign, expo: ExpW'(expo), mant: rounded[MantW-1:0]};
    if (s6_pre_q.mag == '0 || expo < (WideExpW + 2)'(ExpMin)) begin
      norm = FloatZero;
    end else if (expo > (WideExpW + 2)'(ExpMax)) begin
      norm = '{sign: s6_pre_q.sign, expo: ExpW'(ExpMax), mant: '1};
    end
  end

  logic s7_valid_q;
  logic [OperandW-1:0] s7_dst_q;
  gfloat_t s7_value_q;
  logic [31:0] s7_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
      s7_dst_q <= '0;
      s7_value_q <= FloatZero;
      s7_word_q <= '0;
    end else begin
      s7_valid_q <= s6_valid_q;
      if (s6_valid_q) begin
        s7_dst_q <= s6_tag_q.dst;
        s7_value_q <= is_word_op(s6_tag_q.op) ? FloatZero : norm;
        s7_word_q <= s6_word_q;
      end
    end
  end

  assign out_valid_o = s7_valid_q;
  assign out_dst_o = s7_dst_q;
  assign out_value_o = s7_value_q;
  assign out_word_o = s7_word_q;

  `LGN_ASSERT_KNOWN(a_out_valid_known, out_valid_o)
  `LGN_ASSERT(a_out_known, out_valid_o |-> !$isunknown({out_dst_o, out_value_o, out_word_o}))

endmodule
