// Synchronous FIFO with first-word fall-through, stored in a two-port RAM.
// Its ports and cycle behaviour are those of lgn_fifo: a push is at the head
// in the next cycle, and a push into a full FIFO is dropped and reported on
// overflow_o unless the FIFO is popped in the same cycle. Every push waits a
// cycle in a stage register and is written into the RAM from there, and the
// RAM reads a cycle ahead the word that will be at the head. A word pushed
// one or two cycles ago cannot be read from the RAM yet, so the head then
// comes from the stage register or from a copy of it.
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
  logic do_push, do_pop;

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

  // Write stage. The RAM's write enable, address and data are registers, so
  // the macro pins load none of the push and pop logic. Only write_q is
  // reset, the rest follow the push or the write pointer in every cycle.
  logic write_q;
  logic [PtrW-1:0] write_addr_q;
  logic [Width-1:0] stage_q, stage_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= do_push;
    end
  end

  always_ff @(posedge clk_i) begin
    write_addr_q <= wr_ptr_q;
    if (push_i) stage_q <= data_i;
    stage_copy_q <= stage_q;
  end

  // Head source of the next cycle. A push is the head in the next cycle when
  // nothing else is left after the pop. A push that stays at the head, or
  // lands second behind a head popped in the next cycle, is the head two
  // cycles after its push, while its RAM write is under way. Only then would
  // the read address equal the write address, so the RAM is not read.
  logic stage_head_d, stage_second_d, copy_head_d, read;
  logic stage_head_q, stage_second_q, copy_head_q;

  assign stage_head_d = do_push && (count_q == CountW'(do_pop));
  assign stage_second_d = do_push && (count_q == CountW'(1'b1) + CountW'(do_pop));
  assign copy_head_d = stage_head_q ? !do_pop : stage_second_q && do_pop;
  assign read = (count_d != '0) && !stage_head_d && !copy_head_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_head_q   <= 1'b0;
      stage_second_q <= 1'b0;
      copy_head_q    <= 1'b0;
    end else begin
      stage_head_q   <= stage_head_d;
      stage_second_q <= stage_second_d;
      copy_head_q    <= copy_head_d;
    end
  end

  // Storage, with the head read one cycle ahead
  logic [Width-1:0] ram_rdata;

  lgn_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (write_q),
      .waddr_i(write_addr_q),
      .wdata_i(stage_q),
      .re_i   (read),
      .raddr_i(rd_ptr_d),
      .rdata_o(ram_rdata)
  );

  assign data_o = stage_head_q ? stage_q : copy_head_q ? stage_copy_q : ram_rdata;

  `LGN_ASSERT(a_count_range, count_q <= CountW'(Depth))
  `LGN_ASSERT(a_no_pop_empty, pop_i |-> !empty_o)
  `LGN_ASSERT(a_stage_head, stage_head_q |-> write_q && count_q == CountW'(1'b1))
  `LGN_ASSERT(a_stage_second, stage_second_q |-> write_q && count_q == CountW'(2'd2))
  `LGN_ASSERT(a_copy_head, copy_head_q |-> !stage_head_q && count_q != '0)
  `LGN_ASSERT(a_write_newest, write_q |-> count_q != '0 && next_ptr(write_addr_q) == wr_ptr_q)
  `LGN_ASSERT(a_head_known, !empty_o |-> !$isunknown(data_o))
  `LGN_ASSERT_KNOWN(a_ctrl_known, {push_i, pop_i})

endmodule
