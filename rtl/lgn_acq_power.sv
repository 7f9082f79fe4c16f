// Squarer at the head of the lanes. Each coherent sum that leaves the dump
// chain is shifted, saturated to 16 bits and squared, and three cycles later
// the power is added into the noncoherent sum that leaves the ring, which
// goes back in at the ring tail. On the last interval of a pass the new sums
// also go to the peak search, one cell per cycle.
`include "lgn_assert.svh"

module lgn_acq_power
  import lgn_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic [ShiftW-1:0] sq_shift_i,

    input  logic signed [CohAccW-1:0] dump_head_i_i,
    input  logic signed [CohAccW-1:0] dump_head_q_i,
    input  logic        [    NcW-1:0] ring_head_i,
    input  ring_ctl_t                 ring_i,
    output logic        [    NcW-1:0] ring_tail_o,

    output ring_ctl_t            cell_ctl_o,
    output logic     [NcW-1:0] cell_value_o
);

  function automatic logic signed [SquareInW-1:0] clamp_shift(logic signed [CohAccW-1:0] value,
                                                              logic [ShiftW-1:0] shift);
    logic signed [CohAccW-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > 24'sd32767) return SquareInW'(32767);
    if (shifted < -24'sd32768) return SquareInW'(-32768);
    return SquareInW'(shifted);
  endfunction

  // Shift and saturate, square, sum
  logic signed [SquareInW-1:0] a_i_q, a_q_q;
  logic [2*SquareInW-1:0] sq_i_q, sq_q_q;
  logic [NcW-1:0] power_q;

  always_ff @(posedge clk_i) begin
    a_i_q   <= clamp_shift(dump_head_i_i, sq_shift_i);
    a_q_q   <= clamp_shift(dump_head_q_i, sq_shift_i);
    sq_i_q  <= $unsigned(32'(a_i_q) * 32'(a_i_q));
    sq_q_q  <= $unsigned(32'(a_q_q) * 32'(a_q_q));
    power_q <= sq_i_q + sq_q_q;
  end

  // Ring head
  logic [NcW:0] total;

  assign total = {1'b0, ring_head_i} + {1'b0, power_q};

  always_comb begin
    if (ring_i.rotate) ring_tail_o = ring_head_i;
    else if (ring_i.first) ring_tail_o = power_q;
    else ring_tail_o = total[NcW] ? '1 : total[NcW-1:0];
  end

  // Cells of the last interval
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_ctl_o <= '0;
      cell_value_o <= '0;
    end else begin
      cell_ctl_o <= '0;
      if (!clear_i && ring_i.shift && ring_i.last && !ring_i.rotate) begin
        cell_ctl_o   <= ring_i;
        cell_value_o <= ring_tail_o;
      end
    end
  end

  // Assertions
  `LGN_ASSERT(a_power_range, power_q <= 32'h8000_0000 || $isunknown(power_q))
  `LGN_ASSERT_KNOWN(a_ctl_known, {ring_i.shift, ring_i.rotate})
  `LGN_COVER(c_ring_saturates, ring_i.shift && !ring_i.first && !ring_i.rotate && total[NcW])

endmodule
