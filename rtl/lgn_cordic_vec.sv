// Pipelined CORDIC in vectoring mode.
// Each micro-rotation drives y towards zero over two register stages: the
// first adds the lower halves of x and y and registers their carries, the
// second adds the upper halves. An operand pair leaves CordicLatency cycles
// after it enters and a new pair can enter every cycle. The caller must give
// x >= 0. On the way out z holds z_i plus atan2(y, x) in cycles (LSB 2^-24)
// and x holds |(x, y)| times the CORDIC gain of 1.6467602581.
`include "lgn_assert.svh"

module lgn_cordic_vec
  import lgn_discrim_pkg::*;
#(
    parameter int unsigned Width = CordicW,
    parameter int unsigned SideW = 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic signed [ Width-1:0] x_i,
    input  logic signed [ Width-1:0] y_i,
    input  logic signed [AngleW-1:0] z_i,
    input  logic        [ SideW-1:0] side_i,
    output logic                     valid_o,
    output logic signed [ Width-1:0] x_o,
    output logic signed [AngleW-1:0] z_o,
    output logic        [ SideW-1:0] side_o
);

  // atan(2^-i) / (2 pi), rounded to LSB 2^-24 cycle
  localparam int AtanTable[CordicStages] = '{
      2097152,
      1238021,
      654136,
      332050,
      166669,
      83416,
      41718,
      20860,
      10430,
      5215,
      2608,
      1304,
      652,
      326,
      163,
      81,
      41,
      20
  };

  localparam int unsigned LowW = Width / 2;
  localparam int unsigned HighW = Width - LowW;

  // Lower half done, upper half operands waiting
  typedef struct packed {
    logic [HighW-1:0] a;
    logic [HighW-1:0] b;
    logic carry;
    logic [LowW-1:0] low;
  } half_sum_t;

  function automatic half_sum_t add_low(logic [Width-1:0] a, logic [Width-1:0] b, logic carry_in);
    logic [LowW:0] low;
    low = {1'b0, a[LowW-1:0]} + {1'b0, b[LowW-1:0]} + (LowW + 1)'(carry_in);
    add_low = '{a: a[Width-1:LowW], b: b[Width-1:LowW], carry: low[LowW], low: low[LowW-1:0]};
  endfunction

  function automatic logic signed [Width-1:0] add_high(half_sum_t part);
    logic [HighW-1:0] high;
    high = part.a + part.b + HighW'(part.carry);
    return $signed({high, part.low});
  endfunction

  logic                     valid_q[CordicStages];
  logic signed [ Width-1:0] x_q    [CordicStages];
  logic signed [ Width-1:0] y_q    [CordicStages];
  logic signed [AngleW-1:0] z_q    [CordicStages];
  logic        [ SideW-1:0] side_q [CordicStages];

  for (genvar i = 0; i < CordicStages; i++) begin : g_stage
    logic valid_in;
    logic signed [Width-1:0] x_in, y_in, x_shift, y_shift;
    logic [Width-1:0] x_step, y_step;
    logic signed [AngleW-1:0] z_in, z_d;
    logic [SideW-1:0] side_in;
    logic neg;

    if (i == 0) begin : g_first
      assign valid_in = valid_i;
      assign x_in = x_i;
      assign y_in = y_i;
      assign z_in = z_i;
      assign side_in = side_i;
    end else begin : g_next
      assign valid_in = valid_q[i-1];
      assign x_in = x_q[i-1];
      assign y_in = y_q[i-1];
      assign z_in = z_q[i-1];
      assign side_in = side_q[i-1];
    end

    // Rotate towards the x axis, a subtraction as the add of the inverted operand
    assign neg = y_in[Width-1];
    assign x_shift = x_in >>> i;
    assign y_shift = y_in >>> i;
    assign x_step = $unsigned(y_shift) ^ {Width{neg}};
    assign y_step = $unsigned(x_shift) ^ {Width{!neg}};
    assign z_d = neg ? z_in - AngleW'(AtanTable[i]) : z_in + AngleW'(AtanTable[i]);

    // First stage: lower halves, angle and side
    logic valid_mid_q;
    half_sum_t x_mid_q, y_mid_q;
    logic signed [AngleW-1:0] z_mid_q;
    logic [SideW-1:0] side_mid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_mid_q <= 1'b0;
        valid_q[i]  <= 1'b0;
      end else begin
        valid_mid_q <= valid_in;
        valid_q[i]  <= valid_mid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_in) begin
        x_mid_q <= add_low($unsigned(x_in), x_step, neg);
        y_mid_q <= add_low($unsigned(y_in), y_step, !neg);
        z_mid_q <= z_d;
        side_mid_q <= side_in;
      end
    end

    // Second stage: upper halves
    always_ff @(posedge clk_i) begin
      if (valid_mid_q) begin
        x_q[i] <= add_high(x_mid_q);
        y_q[i] <= add_high(y_mid_q);
        z_q[i] <= z_mid_q;
        side_q[i] <= side_mid_q;
      end
    end
  end

  assign valid_o = valid_q[CordicStages-1];
  assign x_o = x_q[CordicStages-1];
  assign z_o = z_q[CordicStages-1];
  assign side_o = side_q[CordicStages-1];

  `LGN_ASSERT_KNOWN(a_valid_known, valid_i)
  `LGN_ASSERT(a_x_nonnegative, valid_i |-> !x_i[Width-1])
  `LGN_ASSERT(a_x_stays_nonnegative, valid_o |-> !x_o[Width-1])

endmodule
