// Largest of a set of unsigned bins, its index (the lowest on a tie) and the
// largest of the other bins, over two cycles
`include "lgn_assert.svh"

module lgn_lock_peak
  import lgn_track_pkg::*;
#(
    parameter int unsigned Bins  = 20,
    parameter int unsigned Width = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                           valid_i,
    input logic [Bins*Width-1:0] bins_i,

    output logic [     Width-1:0] top_o,
    output logic [BitPeriodW-1:0] index_o,
    output logic [     Width-1:0] second_o
);

  localparam int unsigned Groups = (Bins + 3) / 4;

  typedef struct packed {
    logic [Width-1:0] top;
    logic [BitPeriodW-1:0] index;
    logic [Width-1:0] second;
  } peak_t;

  function automatic peak_t merge(peak_t low, peak_t high);
    peak_t result;
    if (high.top > low.top) begin
      result.top = high.top;
      result.index = high.index;
      result.second = (low.top > high.second) ? low.top : high.second;
    end else begin
      result.top = low.top;
      result.index = low.index;
      result.second = (high.top > low.second) ? high.top : low.second;
    end
    return result;
  endfunction

  // Cycle 1: groups of four bins
  peak_t group_q[Groups];
  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        peak_t leaf[4];
        for (int unsigned k = 0; k < 4; k++) begin
          leaf[k].top = (4 * g + k < Bins) ? bins_i[((4*g+k)%Bins)*Width+:Width] : '0;
          leaf[k].index = BitPeriodW'(4 * g + k);
          leaf[k].second = '0;
        end
        group_q[g] <= merge(merge(leaf[0], leaf[1]), merge(leaf[2], leaf[3]));
      end
    end
  end

  // Cycle 2: groups in order
  peak_t peak_q;

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      peak_t acc;
      acc = group_q[0];
      for (int unsigned g = 1; g < Groups; g++) acc = merge(acc, group_q[g]);
      peak_q <= acc;
    end
  end

  assign top_o = peak_q.top;
  assign index_o = peak_q.index;
  assign second_o = peak_q.second;

  `LGN_ASSERT(a_second_below_top, $past(valid_q) |-> second_o <= top_o)

endmodule
