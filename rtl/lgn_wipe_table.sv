`include "lgn_assert.svh"

// Carrier wipe-off table, round(7 cos) and round(7 sin) at the centre of each of 32 phase bins
module lgn_wipe_table
  import lgn_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         valid_i,
    input  logic        [WipeIndexW-1:0] index_i,
    output logic signed [           3:0] cos_o,
    output logic signed [           3:0] sin_o
);

  // Entries 0 to 31, rounded half away from zero
  // verilog_format: off
  localparam logic signed [3:0] CosTable[32] = '{
    7, 7, 6, 5, 4, 3, 2, 1, -1, -2, -3, -4, -5, -6, -7, -7,
    -7, -7, -6, -5, -4, -3, -2, -1, 1, 2, 3, 4, 5, 6, 7, 7
  };
  localparam logic signed [3:0] SinTable[32] = '{
    1, 2, 3, 4, 5, 6, 7, 7, 7, 7, 6, 5, 4, 3, 2, 1,
    -1, -2, -3, -4, -5, -6, -7, -7, -7, -7, -6, -5, -4, -3, -2, -1
  };
  // verilog_format: on

  assign cos_o = CosTable[index_i];
  assign sin_o = SinTable[index_i];

  // Checks
  `LGN_ASSERT_KNOWN(IndexKnownA, valid_i ? index_i : '0)

endmodule
