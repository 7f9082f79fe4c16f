// Epoch terms of the C/N0 meter. The second halves are formed on issue, when
// the previous prompt of the channel is read, and the eleven products take
// stages 1 and 2. Stage 3 adds the products with their rounding, stage 4
// saturates the terms, and stage 5 averages the two components' terms when
// the meter uses both.
`include "lgn_assert.svh"

module lgn_lock_terms
  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import lgn_lock_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       issue_i,
    input logic [4:0] valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input epoch_obs_t obs_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic             write_i,
    input logic [AddrW-1:0] write_chan_i,

    input logic                 other_on_i,
    input logic [NoiseExpW-1:0] noise_expo_i,

    output epoch_terms_t terms_o
);

  localparam int unsigned ProdW = 2 * AccW + 4;
  localparam int unsigned Slots = 2 ** AddrW;
  localparam logic signed [SoftW-1:0] SoftMax = {1'b0, {(SoftW - 1) {1'b1}}};
  localparam logic signed [Cn0TermW-1:0] TermMax = {1'b0, {(Cn0TermW - 1) {1'b1}}};
  localparam logic signed [Cn0TermW-1:0] TermMin = signed'({1'b1, {(Cn0TermW - 1) {1'b0}}});
  localparam logic signed [ProdW-1:0] RoundPair = signed'(ProdW'(11'd1024));

  // A product takes two cycles: two partial products on the low LowW bits of
  // the second operand and on the rest, then their sum
  localparam int unsigned OpW = AccW + 2;
  localparam int unsigned LowW = 13;
  localparam int unsigned PartW = OpW + LowW + 1;

  typedef struct packed {
    logic signed [PartW-1:0] high;
    logic signed [PartW-1:0] low;
  } part_t;

  function automatic logic signed [ProdW-1:0] product(part_t halves);
    return (ProdW'(halves.high) <<< LowW) + ProdW'(halves.low);
  endfunction

  // A product sum with its rounding to 1/1024, then saturated to the term
  // width a stage later
  function automatic logic signed [ProdW-1:0] rounded(logic signed [ProdW-1:0] value);
    return value + signed'(ProdW'(10'd512));
  endfunction

  function automatic logic signed [Cn0TermW-1:0] term(logic signed [ProdW-1:0] value);
    logic signed [ProdW-1:0] scaled;
    scaled = value >>> 10;
    if (scaled > ProdW'(TermMax)) return TermMax;
    if (scaled < $signed(ProdW'(TermMin))) return TermMin;
    return Cn0TermW'(scaled);
  endfunction

  function automatic logic signed [AccW:0] second_half(logic signed [AccW-1:0] prompt, logic signed [AccW-1:0] half);
    return $signed({prompt[AccW-1], prompt}) - $signed({half[AccW-1], half});
  endfunction

  function automatic logic signed [AccW+1:0] half_split(logic signed [AccW-1:0] prompt, logic signed [AccW-1:0] half);
    return $signed({half[AccW-1], half, 1'b0}) - $signed({{2{prompt[AccW-1]}}, prompt});
  endfunction

  // The soft product in steps of about a quarter of the noise power
  // (E|n|^2 = 2^(expo + 15 .. 16) LSB^2, terms in 1/1024 LSB^2)
  function automatic logic signed [SoftW-1:0] soft_product(logic signed [Cn0TermW-1:0] value, logic [NoiseExpW-1:0] expo);
    logic signed [Cn0TermW-1:0] scaled;
    scaled = value >>> ({1'b0, expo} + 7'd3);
    if (scaled > Cn0TermW'(SoftMax)) return SoftMax;
    if (scaled < -Cn0TermW'(SoftMax)) return -SoftMax;
    return SoftW'(scaled);
  endfunction

  function automatic logic signed [Cn0TermW-1:0] mean2(logic signed [Cn0TermW-1:0] a, logic signed [Cn0TermW-1:0] b);
    logic signed [Cn0TermW:0] sum;
    sum = (Cn0TermW + 1)'(a) + (Cn0TermW + 1)'(b);
    return Cn0TermW'(sum >>> 1);
  endfunction

  // Stage 0: second halves. The previous prompt of each channel is read here
  // and written on grid 1.
  cplx_acc_t prompt_prev;
  cplx_acc_t prompt1_q, half1_q, other_half1_q;
  logic signed [AccW:0] second_i1_q, second_q1_q, other_second_i1_q, other_second_q1_q;
  logic signed [AccW+1:0] split_i1_q, split_q1_q, other_split_i1_q, other_split_q1_q;

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      prompt1_q <= obs_i.prompt;
      half1_q <= obs_i.half;
      other_half1_q <= obs_i.other_half;
      second_i1_q <= second_half(obs_i.prompt.i, obs_i.half.i);
      second_q1_q <= second_half(obs_i.prompt.q, obs_i.half.q);
      split_i1_q <= half_split(obs_i.prompt.i, obs_i.half.i);
      split_q1_q <= half_split(obs_i.prompt.q, obs_i.half.q);
      other_second_i1_q <= second_half(obs_i.other_prompt.i, obs_i.other_half.i);
      other_second_q1_q <= second_half(obs_i.other_prompt.q, obs_i.other_half.q);
      other_split_i1_q <= half_split(obs_i.other_prompt.i, obs_i.other_half.i);
      other_split_q1_q <= half_split(obs_i.other_prompt.q, obs_i.other_half.q);
    end
  end

  // The RAM has 2^AddrW rows, so that no channel number reads past it
  lgn_ram_sp #(
      .Depth(Slots),
      .Width($bits(cplx_acc_t))
  ) u_prompt_ram (
      .clk_i  (clk_i),
      .req_i  (issue_i || write_i),
      .we_i   (write_i),
      .addr_i (write_i ? write_chan_i : obs_i.chan[AddrW-1:0]),
      .wdata_i(prompt1_q),
      .rdata_o(prompt_prev)
  );

  // Stage 1: partial products, as written-out multipliers because synthesis
  // left the inferred ones a few picoseconds short in the full build
  localparam int unsigned Products = 11;
  localparam int unsigned HighW = OpW - LowW;

  logic signed [OpW-1:0] mul_a[Products], mul_b[Products];
  part_t part[Products];

  assign mul_a = '{split_i1_q, split_q1_q, OpW'(prompt1_q.i), OpW'(prompt1_q.q), OpW'(half1_q.i),
                   OpW'(half1_q.q), OpW'(prompt1_q.i), other_split_i1_q, other_split_q1_q,
                   OpW'(other_half1_q.i), OpW'(other_half1_q.q)};
  assign mul_b = '{split_i1_q, split_q1_q, OpW'(prompt_prev.i), OpW'(prompt_prev.q), OpW'(second_i1_q),
                   OpW'(second_q1_q), OpW'(prompt1_q.i), other_split_i1_q, other_split_q1_q,
                   OpW'(other_second_i1_q), OpW'(other_second_q1_q)};

  for (genvar k = 0; k < Products; k++) begin : g_product
    lgn_multiplier #(
        .AW(OpW),
        .BW(HighW),
        .ProdW(PartW)
    ) u_high (
        .a_i(mul_a[k]),
        .b_i($signed(mul_b[k][OpW-1:LowW])),
        .prod_o(part[k].high)
    );

    lgn_multiplier #(
        .AW(OpW),
        .BW(LowW + 1),
        .ProdW(PartW)
    ) u_low (
        .a_i(mul_a[k]),
        .b_i(signed'({1'b0, mul_b[k][LowW-1:0]})),
        .prod_o(part[k].low)
    );
  end

  part_t dd_i2_q, dd_q2_q, pc_i2_q, pc_q2_q, ph_i2_q, ph_q2_q;
  part_t od_i2_q, od_q2_q, oh_i2_q, oh_q2_q, ii2_q;
  logic other_on2_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[0]) begin
      dd_i2_q <= part[0];
      dd_q2_q <= part[1];
      pc_i2_q <= part[2];
      pc_q2_q <= part[3];
      ph_i2_q <= part[4];
      ph_q2_q <= part[5];
      ii2_q <= part[6];
      od_i2_q <= part[7];
      od_q2_q <= part[8];
      oh_i2_q <= part[9];
      oh_q2_q <= part[10];
      other_on2_q <= other_on_i;
    end
  end

  // Stage 2: products
  logic signed [ProdW-1:0] dd_i3_q, dd_q3_q, pc_i3_q, pc_q3_q, ph_i3_q, ph_q3_q;
  logic signed [ProdW-1:0] od_i3_q, od_q3_q, oh_i3_q, oh_q3_q, ii3_q;
  logic other_on3_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[1]) begin
      dd_i3_q <= product(dd_i2_q);
      dd_q3_q <= product(dd_q2_q);
      pc_i3_q <= product(pc_i2_q);
      pc_q3_q <= product(pc_q2_q);
      ph_i3_q <= product(ph_i2_q);
      ph_q3_q <= product(ph_q2_q);
      ii3_q <= product(ii2_q);
      od_i3_q <= product(od_i2_q);
      od_q3_q <= product(od_q2_q);
      oh_i3_q <= product(oh_i2_q);
      oh_q3_q <= product(oh_q2_q);
      other_on3_q <= other_on2_q;
    end
  end

  // Stage 3: sums of the products, rounded. The prompt power |h + g|^2 is the
  // half product plus the noise product, so it needs no squares of its own.
  logic signed [ProdW-1:0] noise4_q, half4_q, cons4_q, inphase4_q, other_noise4_q, other_half4_q;
  logic change4_q, other_on4_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[2]) begin
      noise4_q <= rounded(dd_i3_q + dd_q3_q);
      half4_q <= rounded((ph_i3_q + ph_q3_q) <<< 2);
      cons4_q <= rounded(pc_i3_q + pc_q3_q);
      change4_q <= (pc_i3_q + pc_q3_q) < 0;
      inphase4_q <= rounded(((ii3_q <<< 1) - dd_i3_q - dd_q3_q) >>> 1);
      other_noise4_q <= rounded(od_i3_q + od_q3_q);
      other_half4_q <= rounded((oh_i3_q + oh_q3_q) <<< 2);
      other_on4_q <= other_on3_q;
    end
  end

  // Stage 4: terms and prompt powers. The power takes the two roundings
  // back out of the half and noise sums.
  logic signed [Cn0TermW-1:0] noise5_q, half5_q, cons5_q, inphase5_q, other_noise5_q, other_half5_q;
  logic change5_q, other_on5_q;
  logic [ProdW-1:0] power5_q, other_power5_q;
  logic [NoiseExpW-1:0] noise_expo5_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[3]) begin
      noise5_q <= term(noise4_q);
      half5_q <= term(half4_q);
      cons5_q <= term(cons4_q);
      inphase5_q <= term(inphase4_q);
      other_noise5_q <= term(other_noise4_q);
      other_half5_q <= term(other_half4_q);
      change5_q <= change4_q;
      other_on5_q <= other_on4_q;
      power5_q <= unsigned'(half4_q + noise4_q - RoundPair);
      other_power5_q <= unsigned'(other_half4_q + other_noise4_q - RoundPair);
      noise_expo5_q <= noise_expo_i;
    end
  end

  // Stage 5: both components of a two-component channel carry the same
  // power, so their terms are averaged and each term stays that of one prompt
  always_ff @(posedge clk_i) begin
    if (valid_i[4]) begin
      terms_o.noise <= other_on5_q ? mean2(noise5_q, other_noise5_q) : noise5_q;
      terms_o.half <= other_on5_q ? mean2(half5_q, other_half5_q) : half5_q;
      terms_o.inphase <= other_on5_q ? mean2(inphase5_q, other_half5_q) : inphase5_q;
      terms_o.cons <= other_on5_q ? mean2(cons5_q, other_half5_q) : cons5_q;
      terms_o.cons_neg <= other_on5_q ? mean2(-cons5_q, other_half5_q) : -cons5_q;
      terms_o.change <= change5_q;
      terms_o.soft_product <= soft_product(cons5_q, noise_expo5_q);
      terms_o.power <= PowerW'(other_on5_q ? (power5_q + other_power5_q) >> 1 : power5_q);
    end
  end

  // Assertions
  `LGN_ASSERT_NEVER(a_prompt_clash, issue_i && write_i)

endmodule
