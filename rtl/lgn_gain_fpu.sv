// Arithmetic pipeline of the gain unit. Every operation takes seven stages,
// so one result leaves per cycle at most and the write port never clashes.
// The fused multiply-add and the table functions (log2, exp2, reciprocal
// and square-root seeds, PIF correction) share the final normalizer; the
// comparisons and format conversions ride along beside it.
`include "lgn_assert.svh"

module lgn_gain_fpu
  import lgn_track_pkg::*;
  import lgn_gain_pkg::*;
  import lgn_gain_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                in_valid_i,
    input op_t                in_op_i,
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
  localparam int unsigned WideExpW = ExpW + 2;
  localparam int unsigned FracW = 18;
  localparam int unsigned TableW = 25;
  localparam int unsigned FixW = 36;

  typedef logic signed [WideExpW-1:0] wide_exp_t;

  // Exponent of a full-scale working value that normalizes to the largest float
  localparam wide_exp_t ExpSaturate = wide_exp_t'(ExpMax - int'(WorkW - MantW));

  // Value mag 2^expo before normalization
  typedef struct packed {
    logic sign;
    logic [WorkW-1:0] mag;
    wide_exp_t expo;
  } pre_float_t;

  function automatic logic is_table_op(op_t op);
    return op inside {UopLog, UopExp, UopRcpSeed, UopRsqSeed, UopCorr};
  endfunction

  function automatic logic is_word_op(op_t op);
    return op inside {UopCmpLe, UopToInt, UopToLog, UopToGain, UopToHz, UopToReal};
  endfunction

  // Signed fixed point of a float with 24 fraction bits, saturating at +-2^11
  function automatic logic signed [FixW-1:0] to_fixed24(gfloat_t value);
    logic [FixW-1:0] mag;
    int shift;
    mag = '0;
    shift = int'(value.expo) + 24;
    if (value.mant == '0) begin
      mag = '0;
    end else if (shift >= int'(FixW - MantW - 1)) begin
      mag = {1'b0, {(FixW - 1) {1'b1}}};
    end else if (shift >= 0) begin
      mag = FixW'(value.mant) << shift;
    end else if (shift > -MantW) begin
      mag = FixW'(value.mant) >> (-shift);
    end
    return value.sign ? -$signed(mag) : $signed(mag);
  endfunction

  // Float to unsigned integer round(value 2^scale), saturating at the width
  function automatic logic [31:0] round_scaled(gfloat_t value, int scale, int width);
    int shift;
    logic [MantW:0] rounded;
    logic [31:0] limit;
    limit = (32'd1 << width) - 1;
    shift = int'(value.expo) + scale;
    if (value.mant == '0 || value.sign) return '0;
    if (shift >= 0) return limit;
    if (shift < -MantW) return '0;
    rounded = ({1'b0, value.mant} + ((MantW + 1)'(1'b1) << (-shift - 1))) >> (-shift);
    return (32'(rounded) > limit) ? limit : 32'(rounded);
  endfunction

  // Stage 1: operands
  logic s1_valid_q;
  op_t s1_op_q;
  logic [OperandW-1:0] s1_dst_q;
  gfloat_t s1_a_q, s1_b_q, s1_c_q;
  logic s1_neg_p_q, s1_neg_c_q;
  form_t s1_form_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_op_q <= UopFma;
      s1_dst_q <= '0;
      s1_a_q <= FloatZero;
      s1_b_q <= FloatZero;
      s1_c_q <= FloatZero;
      s1_neg_p_q <= 1'b0;
      s1_neg_c_q <= 1'b0;
      s1_form_q <= FormPll3;
    end else begin
      s1_valid_q <= in_valid_i;
      if (in_valid_i) begin
        s1_op_q <= in_op_i;
        s1_dst_q <= in_dst_i;
        s1_a_q <= in_a_i;
        s1_b_q <= in_b_i;
        s1_c_q <= in_c_i;
        s1_neg_p_q <= in_neg_p_i;
        s1_neg_c_q <= in_neg_c_i;
        s1_form_q <= in_form_i;
      end
    end
  end

  // Stage 2: partial products, table addresses and the short operations
  logic s2_valid_q;
  op_t s2_op_q;
  logic [OperandW-1:0] s2_dst_q;
  logic [MantW+11:0] s2_pp_lo_q, s2_pp_hi_q;
  wide_exp_t s2_pexp_q;
  logic s2_psign_q, s2_pzero_q;
  gfloat_t s2_c_q;
  logic [6:0] s2_index_q;
  logic [FracW-1:0] s2_frac_q;
  logic s2_odd_q, s2_special_q;
  wide_exp_t s2_texp_q;
  logic signed [FixW-1:0] s2_fixed_q;
  form_t s2_form_q;
  gfloat_t s2_value_q;
  logic [31:0] s2_word_q;

  // Front end of the table functions
  logic [6:0] t_index;
  logic [FracW-1:0] t_frac;
  logic t_odd, t_special;
  wide_exp_t t_exp;
  logic signed [FixW-1:0] t_fixed;

  always_comb begin
    logic signed [FixW-1:0] fixed;
    logic signed [FixW-1:0] shifted;
    wide_exp_t k;
    shifted = '0;
    k = '0;
    t_index = 7'(s1_a_q.mant[22:17]);
    t_frac = {s1_a_q.mant[16:0], 1'b0};
    t_odd = 1'b0;
    t_special = s1_a_q.mant == '0;
    t_exp = '0;
    t_fixed = '0;
    fixed = to_fixed24(s1_a_q);
    case (s1_op_q)
      UopLog: begin
        // log2 = expo + 23 + log2(mant / 2^23)
        t_fixed = FixW'(wide_exp_t'(s1_a_q.expo) + wide_exp_t'(23)) <<< 24;
      end
      UopExp: begin
        t_exp = wide_exp_t'(fixed >>> 24) - wide_exp_t'(23);
        t_index = 7'(fixed[23:18]);
        t_frac = fixed[17:0];
        t_special = fixed >= (FixW'(ExpMax - 24) <<< 24) || fixed < -(FixW'(ExpMax) <<< 24);
        t_odd = fixed >= 0;
      end
      UopRcpSeed: begin
        t_exp = -wide_exp_t'(s1_a_q.expo) - wide_exp_t'(47);
      end
      UopRsqSeed: begin
        k = wide_exp_t'(s1_a_q.expo) + wide_exp_t'(23);
        t_odd = unsigned'(k[0]);
        t_exp = -(k >>> 1) - wide_exp_t'(24);
      end
      UopCorr: begin
        // Entry at (x + 10) 8, clamped to the table
        shifted = fixed + (FixW'(10) <<< 24);
        t_exp = -wide_exp_t'(CorrFrac);
        if (shifted < 0) begin
          t_index = '0;
          t_frac = '0;
        end else if (shifted >= $signed(FixW'(CorrEntries - 1) <<< 21)) begin
          t_index = 7'(CorrEntries - 2);
          t_frac = '1;
        end else begin
          t_index = 7'(unsigned'(shifted >>> 21));
          t_frac = shifted[20:3];
        end
        t_special = 1'b0;
      end
      default: ;
    endcase
  end

  // Short operations
  logic [31:0] short_word;
  gfloat_t short_value;

  always_comb begin
    gfloat_t abs_a, abs_b;
    logic signed [FixW-1:0] fixed;
    int x_raw;
    short_word = '0;
    short_value = s1_a_q;
    abs_a = s1_a_q;
    abs_b = s1_b_q;
    abs_a.sign = 1'b0;
    abs_b.sign = 1'b0;
    fixed = to_fixed24(s1_a_q);
    x_raw = -int'(s1_a_q.expo) - 24;
    case (s1_op_q)
      UopMax: short_value = float_less(s1_a_q, s1_b_q) ? s1_b_q : s1_a_q;
      UopMin: short_value = float_less(s1_a_q, s1_b_q) ? s1_a_q : s1_b_q;
      UopCmpLe: short_word = 32'(!float_less(abs_b, abs_a));
      UopToInt: begin
        if (s1_a_q.sign || s1_a_q.mant == '0 || fixed < (FixW'(1) <<< 24)) begin
          short_word = 32'd1;
        end else if (fixed >= $signed(FixW'(MaxInterval) <<< 24)) begin
          short_word = MaxInterval;
        end else begin
          short_word = 32'(unsigned'(fixed >>> 24));
        end
      end
      UopToLog: begin
        // Floor to 2^-8, saturated to 16 bits
        if (fixed >= (FixW'(1) <<< (LogW - 1 + 16))) begin
          short_word = 32'(16'h7FFF);
        end else if (fixed < -(FixW'(1) <<< (LogW - 1 + 16))) begin
          short_word = 32'(16'h8000);
        end else begin
          short_word = 32'(LogW'(unsigned'(fixed >>> 16)));
        end
      end
      UopToGain: begin
        if (s1_a_q.mant == '0 || s1_a_q.sign) begin
          short_word = '0;
        end else if (x_raw < 0) begin
          short_word = {10'd0, 6'd0, 16'(round_scaled(s1_a_q, 16, GainMantW))};
        end else if (x_raw > 63) begin
          short_word = {10'd0, 6'd63, 16'(round_scaled(s1_a_q, 79, GainMantW))};
        end else begin
          short_word = {10'd0, 6'(x_raw), 16'(round_scaled(s1_a_q, 16 + x_raw, GainMantW))};
        end
      end
      UopToHz: short_word = round_scaled(s1_a_q, HzFrac, HzW);
      UopToReal: begin
        if (s1_a_q.mant == '0 || int'(s1_a_q.expo) + 8 < -128) begin
          short_word = '0;
        end else if (int'(s1_a_q.expo) + 8 > 127) begin
          short_word = 32'(24'h7F_FFFF);
        end else begin
          short_word = 32'({8'(int'(s1_a_q.expo) + 8), s1_a_q.mant[23:8]});
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_op_q <= UopFma;
      s2_dst_q <= '0;
      s2_pp_lo_q <= '0;
      s2_pp_hi_q <= '0;
      s2_pexp_q <= '0;
      s2_psign_q <= 1'b0;
      s2_pzero_q <= 1'b1;
      s2_c_q <= FloatZero;
      s2_index_q <= '0;
      s2_frac_q <= '0;
      s2_odd_q <= 1'b0;
      s2_special_q <= 1'b0;
      s2_texp_q <= '0;
      s2_fixed_q <= '0;
      s2_form_q <= FormPll3;
      s2_value_q <= FloatZero;
      s2_word_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_op_q <= s1_op_q;
        s2_dst_q <= s1_dst_q;
        s2_pp_lo_q <= (MantW + 12)'(s1_a_q.mant) * (MantW + 12)'(s1_b_q.mant[11:0]);
        s2_pp_hi_q <= (MantW + 12)'(s1_a_q.mant) * (MantW + 12)'(s1_b_q.mant[23:12]);
        s2_pexp_q <= wide_exp_t'(s1_a_q.expo) + wide_exp_t'(s1_b_q.expo);
        s2_psign_q <= s1_a_q.sign ^ s1_b_q.sign ^ s1_neg_p_q;
        s2_pzero_q <= s1_a_q.mant == '0 || s1_b_q.mant == '0;
        s2_c_q <= '{sign: s1_c_q.sign ^ s1_neg_c_q, expo: s1_c_q.expo, mant: s1_c_q.mant};
        s2_index_q <= t_index;
        s2_frac_q <= t_frac;
        s2_odd_q <= t_odd;
        s2_special_q <= t_special;
        s2_texp_q <= t_exp;
        s2_fixed_q <= t_fixed;
        s2_form_q <= s1_form_q;
        s2_value_q <= short_value;
        s2_word_q <= short_word;
      end
    end
  end

  // Stage 3: product sum and table reads
  logic s3_valid_q;
  op_t s3_op_q;
  logic [OperandW-1:0] s3_dst_q;
  logic [ProdW-1:0] s3_prod_q;
  wide_exp_t s3_pexp_q;
  logic s3_psign_q;
  gfloat_t s3_c_q;
  logic [TableW-1:0] s3_base_q;
  logic signed [TableW:0] s3_delta_q;
  logic [FracW-1:0] s3_frac_q;
  logic s3_special_q, s3_odd_q;
  wide_exp_t s3_texp_q;
  logic signed [FixW-1:0] s3_fixed_q;
  gfloat_t s3_value_q;
  logic [31:0] s3_word_q;

  function automatic logic [TableW-1:0] table_entry(op_t op, form_t form, logic odd,
                                                    logic [6:0] index);
    case (op)
      UopLog: return Log2Table[index];
      UopExp: return Exp2Table[index];
      UopRcpSeed: return RcpTable[index];
      UopRsqSeed: return odd ? RsqOddTable[index] : RsqEvenTable[index];
      default: begin
        case (form)
          FormPll1: return TableW'(CorrPll1[index]);
          FormPll2: return TableW'(CorrPll2[index]);
          FormFll1: return TableW'(CorrFll1[index]);
          FormFll2: return TableW'(CorrFll2[index]);
          FormPll3: return TableW'(CorrPll3[index]);
          default: return '0;
        endcase
      end
    endcase
  endfunction

  logic [TableW-1:0] entry_low, entry_high;

  assign entry_low = table_entry(s2_op_q, s2_form_q, s2_odd_q, s2_index_q);
  assign entry_high = table_entry(s2_op_q, s2_form_q, s2_odd_q, s2_index_q + 7'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_op_q <= UopFma;
      s3_dst_q <= '0;
      s3_prod_q <= '0;
      s3_pexp_q <= '0;
      s3_psign_q <= 1'b0;
      s3_c_q <= FloatZero;
      s3_base_q <= '0;
      s3_delta_q <= '0;
      s3_frac_q <= '0;
      s3_special_q <= 1'b0;
      s3_odd_q <= 1'b0;
      s3_texp_q <= '0;
      s3_fixed_q <= '0;
      s3_value_q <= FloatZero;
      s3_word_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_op_q <= s2_op_q;
        s3_dst_q <= s2_dst_q;
        s3_prod_q <= s2_pzero_q ? '0 : ProdW'(s2_pp_lo_q) + (ProdW'(s2_pp_hi_q) << 12);
        s3_pexp_q <= s2_pexp_q;
        s3_psign_q <= s2_psign_q;
        s3_c_q <= s2_c_q;
        s3_base_q <= entry_low;
        s3_delta_q <= $signed({1'b0, entry_high}) - $signed({1'b0, entry_low});
        s3_frac_q <= s2_frac_q;
        s3_special_q <= s2_special_q;
        s3_odd_q <= s2_odd_q;
        s3_texp_q <= s2_texp_q;
        s3_fixed_q <= s2_fixed_q;
        s3_value_q <= s2_value_q;
        s3_word_q <= s2_word_q;
      end
    end
  end

  // Stage 4: alignment of the addend and the interpolation product
  logic s4_valid_q;
  op_t s4_op_q;
  logic [OperandW-1:0] s4_dst_q;
  logic [WorkW-1:0] s4_big_q, s4_small_q;
  logic s4_big_sign_q, s4_small_sign_q;
  wide_exp_t s4_exp_q;
  logic [TableW-1:0] s4_base_q;
  logic signed [TableW+FracW+1:0] s4_step_q;
  logic s4_special_q, s4_odd_q;
  wide_exp_t s4_texp_q;
  logic signed [FixW-1:0] s4_fixed_q;
  gfloat_t s4_value_q;
  logic [31:0] s4_word_q;

  logic [WorkW-1:0] align_big, align_small;
  logic align_big_sign, align_small_sign;
  wide_exp_t align_exp;

  always_comb begin
    logic [WorkW-1:0] prod, addend;
    wide_exp_t prod_exp, add_exp, diff;
    logic prod_zero, add_zero, prod_first;
    prod = WorkW'(s3_prod_q);
    addend = WorkW'(s3_c_q.mant) << MantW;
    prod_exp = s3_pexp_q;
    add_exp = wide_exp_t'(s3_c_q.expo) - wide_exp_t'(MantW);
    prod_zero = s3_prod_q == '0;
    add_zero = s3_c_q.mant == '0;
    prod_first = add_zero || (!prod_zero && prod_exp >= add_exp);
    diff = prod_first ? prod_exp - add_exp : add_exp - prod_exp;
    align_big = prod_first ? prod : addend;
    align_small = prod_first ? addend : prod;
    align_big_sign = prod_first ? s3_psign_q : s3_c_q.sign;
    align_small_sign = prod_first ? s3_c_q.sign : s3_psign_q;
    align_exp = prod_first ? prod_exp : add_exp;
    if ((prod_first ? add_zero : prod_zero) || diff >= wide_exp_t'(WorkW)) begin
      align_small = '0;
    end else begin
      align_small = align_small >> diff;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_op_q <= UopFma;
      s4_dst_q <= '0;
      s4_big_q <= '0;
      s4_small_q <= '0;
      s4_big_sign_q <= 1'b0;
      s4_small_sign_q <= 1'b0;
      s4_exp_q <= '0;
      s4_base_q <= '0;
      s4_step_q <= '0;
      s4_special_q <= 1'b0;
      s4_odd_q <= 1'b0;
      s4_texp_q <= '0;
      s4_fixed_q <= '0;
      s4_value_q <= FloatZero;
      s4_word_q <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      if (s3_valid_q) begin
        s4_op_q <= s3_op_q;
        s4_dst_q <= s3_dst_q;
        s4_big_q <= align_big;
        s4_small_q <= align_small;
        s4_big_sign_q <= align_big_sign;
        s4_small_sign_q <= align_small_sign;
        s4_exp_q <= align_exp;
        s4_base_q <= s3_base_q;
        s4_step_q <= (TableW + FracW + 2)'(s3_delta_q) * (TableW + FracW + 2)'($signed({1'b0, s3_frac_q}));
        s4_special_q <= s3_special_q;
        s4_odd_q <= s3_odd_q;
        s4_texp_q <= s3_texp_q;
        s4_fixed_q <= s3_fixed_q;
        s4_value_q <= s3_value_q;
        s4_word_q <= s3_word_q;
      end
    end
  end

  // Stage 5: sum, the interpolated table value and loads
  logic s5_valid_q;
  op_t s5_op_q;
  logic [OperandW-1:0] s5_dst_q;
  pre_float_t s5_pre_q;
  logic [31:0] s5_word_q;

  pre_float_t sum_pre, table_pre;

  always_comb begin
    logic [WorkW:0] diff_big;
    logic [WorkW-1:0] diff_small;
    diff_big = {1'b0, s4_big_q} - {1'b0, s4_small_q};
    diff_small = s4_small_q - s4_big_q;
    sum_pre = '0;
    sum_pre.expo = s4_exp_q;
    if (s4_big_sign_q == s4_small_sign_q) begin
      sum_pre.mag = s4_big_q + s4_small_q;
      sum_pre.sign = s4_big_sign_q;
    end else begin
      sum_pre.mag = diff_big[WorkW] ? diff_small : diff_big[WorkW-1:0];
      sum_pre.sign = diff_big[WorkW] ? s4_small_sign_q : s4_big_sign_q;
    end
  end

  always_comb begin
    logic signed [FixW-1:0] interp;
    logic signed [FixW-1:0] total;
    total = '0;
    table_pre = '0;
    interp = $signed(FixW'(s4_base_q)) + FixW'(s4_step_q >>> FracW);
    table_pre.mag = WorkW'(interp[TableW:0]);
    table_pre.expo = s4_texp_q;
    case (s4_op_q)
      UopLog: begin
        if (s4_special_q) begin
          table_pre.sign = 1'b1;
          table_pre.mag = WorkW'(1) << 9;
          table_pre.expo = '0;
        end else begin
          total = s4_fixed_q + interp;
          table_pre.sign = total < 0;
          table_pre.mag = WorkW'(unsigned'(total < 0 ? -total : total));
          table_pre.expo = -wide_exp_t'(24);
        end
      end
      UopExp: begin
        // Out of range: the largest value above, zero below
        if (s4_special_q) begin
          table_pre.mag = s4_odd_q ? {WorkW{1'b1}} : '0;
          table_pre.expo = s4_odd_q ? ExpSaturate : wide_exp_t'(0);
        end
      end
      UopRcpSeed: begin
        if (s4_special_q) begin
          table_pre.mag = {WorkW{1'b1}};
          table_pre.expo = ExpSaturate;
        end
      end
      UopRsqSeed: if (s4_special_q) table_pre.mag = '0;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s5_op_q <= UopFma;
      s5_dst_q <= '0;
      s5_pre_q <= '0;
      s5_word_q <= '0;
    end else begin
      s5_valid_q <= s4_valid_q;
      if (s4_valid_q) begin
        s5_op_q <= s4_op_q;
        s5_dst_q <= s4_dst_q;
        if (s4_op_q == UopFma) begin
          s5_pre_q <= sum_pre;
        end else if (is_table_op(s4_op_q)) begin
          s5_pre_q <= table_pre;
        end else begin
          s5_pre_q <= '{sign: s4_value_q.sign, mag: WorkW'(s4_value_q.mant),
                        expo: wide_exp_t'(s4_value_q.expo)};
        end
        s5_word_q <= s4_word_q;
      end
    end
  end

  // Stage 6: leading zeros
  logic s6_valid_q;
  op_t s6_op_q;
  logic [OperandW-1:0] s6_dst_q;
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
      s6_op_q <= UopFma;
      s6_dst_q <= '0;
      s6_pre_q <= '0;
      s6_zeros_q <= '0;
      s6_word_q <= '0;
    end else begin
      s6_valid_q <= s5_valid_q;
      if (s5_valid_q) begin
        s6_op_q <= s5_op_q;
        s6_dst_q <= s5_dst_q;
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
        s7_dst_q <= s6_dst_q;
        s7_value_q <= is_word_op(s6_op_q) ? FloatZero : norm;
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
