// Scales a signed word by 115/154 (L1 to L5), rounded half up, in four stages
`include "lgn_assert.svh"

module lgn_aid_scale #(
    parameter int unsigned Width = 40
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    valid_i,
    input logic signed [Width-1:0] value_i,

    output logic                    valid_o,
    output logic signed [Width-1:0] value_o
);

  // K = round(115/154 * 2^30) = 801,820,193 in canonical signed digits:
  // 2^30 - 2^28 - 2^22 + 2^20 - 2^18 - 2^16 - 2^14 + 2^12 - 2^9 + 2^5 + 2^0
  localparam int unsigned ProdW = Width + 32;
  localparam int unsigned Stages = 4;

  typedef logic signed [ProdW-1:0] prod_t;

  prod_t x;
  prod_t [5:0] pair_q;
  prod_t [2:0] quad_q;
  prod_t [1:0] half_q;
  prod_t sum_q;
  logic [Stages-1:0] valid_q;

  assign x = prod_t'(value_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q  <= '0;
      quad_q  <= '0;
      half_q  <= '0;
      sum_q   <= '0;
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};

      // Digit pairs, with the rounding half
      pair_q[0] <= x + (x <<< 5);
      pair_q[1] <= (x <<< 12) - (x <<< 9);
      pair_q[2] <= -(x <<< 14) - (x <<< 16);
      pair_q[3] <= (x <<< 20) - (x <<< 18);
      pair_q[4] <= -(x <<< 22) - (x <<< 28);
      pair_q[5] <= (x <<< 30) + (prod_t'(1) <<< 29);

      // Adder tree
      quad_q[0] <= pair_q[0] + pair_q[1];
      quad_q[1] <= pair_q[2] + pair_q[3];
      quad_q[2] <= pair_q[4] + pair_q[5];
      half_q[0] <= quad_q[0] + quad_q[1];
      half_q[1] <= quad_q[2];
      sum_q <= half_q[0] + half_q[1];
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign value_o = Width'(sum_q >>> 30);

  `LGN_ASSERT_KNOWN(a_valid_known, valid_i)

endmodule
