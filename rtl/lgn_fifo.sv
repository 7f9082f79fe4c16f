// Flop-based synchronous FIFO with first-word fall-through.
// A push into a full FIFO is ignored and reported on overflow_o, so the
// caller can count the drop. The storage is a packed vector so that synthesis
// builds it from flops whatever its size, instead of taking it for a RAM.
`include "lgn_assert.svh"

module lgn_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 8,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [ Width-1:0] data_i,
    input  logic              pop_i,
    output logic [ Width-1:0] data_o,
    output logic              empty_o,
    output logic              full_o,
    output logic              overflow_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned ReadDepth = 2 ** PtrW;

  logic [Depth-1:0][Width-1:0] mem_q;
  logic [ReadDepth-1:0][Width-1:0] mem_read;
  logic [PtrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic do_push, do_pop;

  assign empty_o = (count_q == '0);
  assign full_o = (count_q == CountW'(Depth));
  assign do_pop = pop_i && !empty_o;
  assign do_push = push_i && (!full_o || do_pop);
  assign overflow_o = push_i && full_o && !do_pop;
  assign data_o = mem_read[rd_ptr_q];
  assign count_o = count_q;

  // Pointer values past the last entry read the last entry
  for (genvar i = 0; i < ReadDepth; i++) begin : g_read
    assign mem_read[i] = mem_q[(i < Depth) ? i : Depth - 1];
  end

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (do_push) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (do_pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      count_q <= count_q + CountW'(do_push) - CountW'(do_pop);
    end
  end

  // Storage is not reset; entries are read only after they are written
  always_ff @(posedge clk_i) begin
    if (do_push) mem_q[wr_ptr_q] <= data_i;
  end

  `LGN_ASSERT(a_count_range, count_q <= CountW'(Depth))
  `LGN_ASSERT(a_no_pop_empty, pop_i |-> !empty_o)
  `LGN_ASSERT_KNOWN(a_ctrl_known, {push_i, pop_i})

endmodule
