// Remainder of an unsigned division, one dividend bit per cycle (restoring)
`include "lgn_assert.svh"

module lgn_serial_rem #(
    parameter int unsigned DividendW = 16,
    parameter int unsigned DivisorW = 11
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 start_i,
    input logic [DividendW-1:0] dividend_i,
    input logic [ DivisorW-1:0] divisor_i,

    output logic                busy_o,
    output logic [DivisorW-1:0] rem_o
);

  localparam int unsigned StepW = $clog2(DividendW + 1);

  logic [DividendW-1:0] dividend_q;
  logic [DivisorW-1:0] divisor_q;
  logic [DivisorW:0] rem_q;
  logic [DivisorW:0] shifted;
  logic [StepW-1:0] steps_q;

  assign shifted = {rem_q[DivisorW-1:0], dividend_q[DividendW-1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dividend_q <= '0;
      divisor_q <= '0;
      rem_q <= '0;
      steps_q <= '0;
    end else if (start_i) begin
      dividend_q <= dividend_i;
      divisor_q <= divisor_i;
      rem_q <= '0;
      steps_q <= StepW'(DividendW);
    end else if (steps_q != '0) begin
      dividend_q <= dividend_q << 1;
      rem_q <= (shifted >= {1'b0, divisor_q}) ? shifted - {1'b0, divisor_q} : shifted;
      steps_q <= steps_q - 1'b1;
    end
  end

  assign busy_o = (steps_q != '0);
  assign rem_o  = rem_q[DivisorW-1:0];

  `LGN_ASSERT(a_divisor_nonzero, start_i |-> divisor_i != '0)
  `LGN_ASSERT(a_rem_below_divisor, !busy_o && $past(busy_o) |-> rem_q < {1'b0, divisor_q})

endmodule
