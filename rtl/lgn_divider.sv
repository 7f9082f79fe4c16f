// Pipelined restoring divider for quotients in [0, 1].
// Every register stage decides one quotient bit, integer bit first, by a trial
// subtraction of the denominator from the shifted partial remainder. The
// result floor(num * 2^FracW / den) leaves FracW + 1 cycles after the
// operands, and a new division can start every cycle. The caller must give
// num <= den and handle den == 0, for which the quotient is all ones.
`include "lgn_assert.svh"

module lgn_divider #(
    parameter  int unsigned Width = 33,
    parameter  int unsigned FracW = 16,
    parameter  int unsigned SideW = 1,
    localparam int unsigned Steps = FracW + 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [Width-1:0] num_i,
    input  logic [Width-1:0] den_i,
    input  logic [SideW-1:0] side_i,
    output logic             valid_o,
    output logic [  FracW:0] quot_o,
    output logic [SideW-1:0] side_o
);

  logic             valid_q[Steps];
  logic [Width-1:0] rem_q  [Steps];
  logic [Width-1:0] den_q  [Steps];
  logic [  FracW:0] quot_q [Steps];
  logic [SideW-1:0] side_q [Steps];

  for (genvar k = 0; k < Steps; k++) begin : g_step
    logic valid_in;
    logic [Width:0] partial;
    logic [Width-1:0] den_in;
    logic [FracW-1:0] quot_in;
    logic [SideW-1:0] side_in;
    logic [Width+1:0] trial;
    logic bit_d;

    if (k == 0) begin : g_first
      assign valid_in = valid_i;
      assign partial  = {1'b0, num_i};
      assign den_in   = den_i;
      assign quot_in  = '0;
      assign side_in  = side_i;
    end else begin : g_next
      assign valid_in = valid_q[k-1];
      assign partial  = {rem_q[k-1], 1'b0};
      assign den_in   = den_q[k-1];
      assign quot_in  = quot_q[k-1][FracW-1:0];
      assign side_in  = side_q[k-1];
    end

    // Trial subtraction
    assign trial = {1'b0, partial} - {2'b00, den_in};
    assign bit_d = !trial[Width+1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[k] <= 1'b0;
      end else begin
        valid_q[k] <= valid_in;
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_in) begin
        rem_q[k]  <= bit_d ? trial[Width-1:0] : partial[Width-1:0];
        den_q[k]  <= den_in;
        quot_q[k] <= {quot_in, bit_d};
        side_q[k] <= side_in;
      end
    end
  end

  assign valid_o = valid_q[Steps-1];
  assign quot_o  = quot_q[Steps-1];
  assign side_o  = side_q[Steps-1];

  `LGN_ASSERT_KNOWN(a_valid_known, valid_i)
  `LGN_ASSERT(a_num_in_range, valid_i |-> num_i <= den_i)

endmodule
