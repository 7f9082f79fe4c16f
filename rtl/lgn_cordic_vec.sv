// Pipelined CORDIC in vectoring mode.
// Each register stage performs one micro-rotation that drives y towards zero,
// so an operand pair leaves CordicStages cycles after it enters and a new pair
// can enter every cycle. The caller must give x >= 0. On the way out z holds
// z_i plus atan2(y, x) in cycles (LSB 2^-24) and x holds |(x, y)| times the
// CORDIC gain of 1.6467602581.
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

  logic                     valid_q[CordicStages];
  logic signed [ Width-1:0] x_q    [CordicStages];
  logic signed [ Width-1:0] y_q    [CordicStages];
  logic signed [AngleW-1:0] z_q    [CordicStages];
  logic        [ SideW-1:0] side_q [CordicStages];

  for (genvar i = 0; i < CordicStages; i++) begin : g_stage
    logic valid_in;
    logic signed [Width-1:0] x_in, y_in, x_d, y_d;
    logic signed [AngleW-1:0] z_in, z_d;
    logic [SideW-1:0] side_in;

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

    // Rotate towards the x axis
    always_comb begin
      if (!y_in[Width-1]) begin
        x_d = x_in + (y_in >>> i);
        y_d = y_in - (x_in >>> i);
        z_d = z_in + AngleW'(AtanTable[i]);
      end else begin
        x_d = x_in - (y_in >>> i);
        y_d = y_in + (x_in >>> i);
        z_d = z_in - AngleW'(AtanTable[i]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i] <= 1'b0;
      end else begin
        valid_q[i] <= valid_in;
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_in) begin
        x_q[i] <= x_d;
        y_q[i] <= y_d;
        z_q[i] <= z_d;
        side_q[i] <= side_in;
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
