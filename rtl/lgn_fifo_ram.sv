// Synchronous FIFO with first-word fall-through, stored in a two-port RAM.
// Its ports and cycle behaviour are those of lgn_fifo: a push is at the head
// in the next cycle, and a push into a full FIFO is dropped and reported on
// overflow_o unless the FIFO is popped in the same cycle. The RAM reads a
// cycle ahead the word that will be at the head. A word pushed into a FIFO
// that is empty after this cycle's pop is not yet readable in the next cycle,
// so it also goes to a bypass register, which is the head for that one cycle.
`include "lgn_assert.svh"

module lgn_fifo_ram #(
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

  logic [PtrW-1:0] wr_ptr_q, rd_ptr_q, rd_ptr_d;
  logic [CountW-1:0] count_q, count_d;
  logic do_push, do_pop, bypass_d, read;

  assign empty_o = (count_q == '0);
  assign full_o = (count_q == CountW'(Depth));
  assign do_pop = pop_i && !empty_o;
  assign do_push = push_i && (!full_o || do_pop);
  assign overflow_o = push_i && full_o && !do_pop;
  assign count_o = count_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign rd_ptr_d = do_pop ? next_ptr(rd_ptr_q) : rd_ptr_q;
  assign count_d = count_q + CountW'(do_push) - CountW'(do_pop);

  // The push becomes the head when nothing else is left after the pop
  assign bypass_d = do_push && (count_q == CountW'(do_pop));
  assign read = (count_d != '0) && !bypass_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (do_push) wr_ptr_q <= next_ptr(wr_ptr_q);
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // Storage, with the head read one cycle ahead
  logic [Width-1:0] ram_rdata;

  lgn_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (do_push),
      .waddr_i(wr_ptr_q),
      .wdata_i(data_i),
      .re_i   (read),
      .raddr_i(rd_ptr_d),
      .rdata_o(ram_rdata)
  );

  // Bypass of a push that is the head in the next cycle
  logic bypass_q;
  logic [Width-1:0] bypass_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= bypass_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bypass_d) bypass_data_q <= data_i;
  end

  assign data_o = bypass_q ? bypass_data_q : ram_rdata;

  `LGN_ASSERT(a_count_range, count_q <= CountW'(Depth))
  `LGN_ASSERT(a_no_pop_empty, pop_i |-> !empty_o)
  `LGN_ASSERT(a_bypass_one_entry, bypass_q |-> count_q != '0)
  `LGN_ASSERT(a_head_known, !empty_o |-> !$isunknown(data_o))
  `LGN_ASSERT_KNOWN(a_ctrl_known, {push_i, pop_i})

endmodule
