// Epoch terms of the C/N0 meter. The previous prompt of the channel is read
// on issue and written a cycle later, and the second halves, eleven products
// and their rounded sums follow in stages 1 to 3. Stage 4 averages the two
// components' terms when the meter uses both.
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
    input logic [3:0] valid_i,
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

  // Round a product to 1/1024 and saturate it to the sum term width
  function automatic logic signed [Cn0TermW-1:0] term(logic signed [ProdW-1:0] value);
    logic signed [ProdW-1:0] scaled;
    scaled = (value + signed'(ProdW'(10'd512))) >>> 10;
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

  // Previous prompt of each channel, read on grid 0 and written on grid 1
  cplx_acc_t prompt_prev;
  cplx_acc_t prompt1_q, half1_q, other1_q, other_half1_q;

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      prompt1_q <= obs_i.prompt;
      half1_q <= obs_i.half;
      other1_q <= obs_i.other_prompt;
      other_half1_q <= obs_i.other_half;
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

  // Stage 2: operands
  cplx_acc_t prompt2_q, prev2_q, half2_q;
  logic signed [AccW:0] second_i2_q, second_q2_q;
  logic signed [AccW+1:0] split_i2_q, split_q2_q;
  cplx_acc_t other_half2_q;
  logic signed [AccW:0] other_second_i2_q, other_second_q2_q;
  logic signed [AccW+1:0] other_split_i2_q, other_split_q2_q;
  logic other_on2_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[0]) begin
      prompt2_q <= prompt1_q;
      prev2_q <= prompt_prev;
      half2_q <= half1_q;
      second_i2_q <= second_half(prompt1_q.i, half1_q.i);
      second_q2_q <= second_half(prompt1_q.q, half1_q.q);
      split_i2_q <= half_split(prompt1_q.i, half1_q.i);
      split_q2_q <= half_split(prompt1_q.q, half1_q.q);
      other_half2_q <= other_half1_q;
      other_second_i2_q <= second_half(other1_q.i, other_half1_q.i);
      other_second_q2_q <= second_half(other1_q.q, other_half1_q.q);
      other_split_i2_q <= half_split(other1_q.i, other_half1_q.i);
      other_split_q2_q <= half_split(other1_q.q, other_half1_q.q);
      other_on2_q <= other_on_i;
    end
  end

  // Stage 3: products
  logic signed [ProdW-1:0] dd_i3_q, dd_q3_q, pc_i3_q, pc_q3_q, ph_i3_q, ph_q3_q;
  logic signed [ProdW-1:0] od_i3_q, od_q3_q, oh_i3_q, oh_q3_q, ii3_q;
  logic other_on3_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[1]) begin
      dd_i3_q <= ProdW'(split_i2_q) * ProdW'(split_i2_q);
      dd_q3_q <= ProdW'(split_q2_q) * ProdW'(split_q2_q);
      pc_i3_q <= ProdW'(prompt2_q.i) * ProdW'(prev2_q.i);
      pc_q3_q <= ProdW'(prompt2_q.q) * ProdW'(prev2_q.q);
      ph_i3_q <= ProdW'(half2_q.i) * ProdW'(second_i2_q);
      ph_q3_q <= ProdW'(half2_q.q) * ProdW'(second_q2_q);
      ii3_q <= ProdW'(prompt2_q.i) * ProdW'(prompt2_q.i);
      od_i3_q <= ProdW'(other_split_i2_q) * ProdW'(other_split_i2_q);
      od_q3_q <= ProdW'(other_split_q2_q) * ProdW'(other_split_q2_q);
      oh_i3_q <= ProdW'(other_half2_q.i) * ProdW'(other_second_i2_q);
      oh_q3_q <= ProdW'(other_half2_q.q) * ProdW'(other_second_q2_q);
      other_on3_q <= other_on2_q;
    end
  end

  // Stage 4: sum terms. The prompt power |h + g|^2 is the half product
  // plus the noise product, so it needs no squares of its own.
  logic signed [Cn0TermW-1:0] noise4_q, half4_q, cons4_q, other_noise4_q, other_half4_q, inphase4_q;
  logic change4_q, other_on4_q;
  logic [ProdW-1:0] power4_q, other_power4_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[2]) begin
      noise4_q <= term(dd_i3_q + dd_q3_q);
      half4_q <= term((ph_i3_q + ph_q3_q) <<< 2);
      cons4_q <= term(pc_i3_q + pc_q3_q);
      change4_q <= (pc_i3_q + pc_q3_q) < 0;
      inphase4_q <= term(((ii3_q <<< 1) - dd_i3_q - dd_q3_q) >>> 1);
      other_noise4_q <= term(od_i3_q + od_q3_q);
      other_half4_q <= term((oh_i3_q + oh_q3_q) <<< 2);
      other_on4_q <= other_on3_q;
      power4_q <= unsigned'(((ph_i3_q + ph_q3_q) <<< 2) + dd_i3_q + dd_q3_q);
      other_power4_q <= unsigned'(((oh_i3_q + oh_q3_q) <<< 2) + od_i3_q + od_q3_q);
    end
  end

  // Both components of a two-component channel carry the same power, so
  // their terms are averaged and each term stays that of one prompt
  always_ff @(posedge clk_i) begin
    if (valid_i[3]) begin
      terms_o.noise <= other_on4_q ? mean2(noise4_q, other_noise4_q) : noise4_q;
      terms_o.half <= other_on4_q ? mean2(half4_q, other_half4_q) : half4_q;
      terms_o.inphase <= other_on4_q ? mean2(inphase4_q, other_half4_q) : inphase4_q;
      terms_o.cons <= other_on4_q ? mean2(cons4_q, other_half4_q) : cons4_q;
      terms_o.cons_neg <= other_on4_q ? mean2(-cons4_q, other_half4_q) : -cons4_q;
      terms_o.change <= change4_q;
      terms_o.soft_product <= soft_product(cons4_q, noise_expo_i);
      terms_o.power <= PowerW'(other_on4_q ? (power4_q + other_power4_q) >> 1 : power4_q);
    end
  end

  // Assertions
  `LGN_ASSERT_NEVER(a_prompt_clash, issue_i && write_i)

endmodule
