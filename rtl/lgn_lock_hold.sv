// Holds one observation until its pipeline's grid cycle
`include "lgn_assert.svh"

module lgn_lock_hold #(
    parameter int unsigned Width = 8,
    parameter logic [1:0] Grid = 2'd0
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] grid_i,

    input logic             valid_i,
    input logic [Width-1:0] data_i,

    output logic             issue_o,
    output logic [Width-1:0] data_o
);

  logic valid_q;
  logic [Width-1:0] data_q;

  assign issue_o = valid_q && (grid_i == Grid);
  assign data_o  = data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else if (valid_i) valid_q <= 1'b1;
    else if (issue_o) valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) data_q <= data_i;
  end

  // The stream brings at most one item per grid period, so an item never
  // finds the previous one still waiting
  `LGN_ASSERT_NEVER(a_overflow, valid_i && valid_q && !issue_o)
  `LGN_ASSERT_KNOWN(a_valid_known, valid_i)

endmodule
