// Properties of lgn_fifo for simulation, the same as those of the formal harness
module lgn_fifo_sva #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 8,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              push_i,
    input logic [ Width-1:0] data_i,
    input logic              pop_i,
    input logic [ Width-1:0] data_o,
    input logic              empty_o,
    input logic              full_o,
    input logic              overflow_o,
    input logic [CountW-1:0] count_o
);

  // Occupancy kept from the ports alone
  logic accept_push, accept_pop;
  logic [CountW-1:0] level_q;

  assign accept_pop = pop_i && level_q != '0;
  assign accept_push = push_i && (level_q != CountW'(Depth) || accept_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) level_q <= '0;
    else level_q <= level_q + CountW'(accept_push) - CountW'(accept_pop);
  end

  // Tracked entry, the next one taken whenever none is tracked
  logic tracked_q;
  logic [Width-1:0] tracked_data_q;
  logic [CountW-1:0] ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      tracked_data_q <= '0;
      ahead_q <= '0;
    end else if (!tracked_q) begin
      if (accept_push) begin
        tracked_q <= 1'b1;
        tracked_data_q <= data_i;
        ahead_q <= level_q - CountW'(accept_pop);
      end
    end else if (accept_pop) begin
      if (ahead_q == '0) tracked_q <= 1'b0;
      else ahead_q <= ahead_q - 1'b1;
    end
  end

  // Properties
  p_count: assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == level_q);
  p_empty: assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o == (level_q == '0));
  p_full: assert property (@(posedge clk_i) disable iff (!rst_ni)
                           full_o == (level_q == CountW'(Depth)));
  p_overflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
                               overflow_o == (push_i && !accept_push));
  p_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            tracked_q && ahead_q == '0 |-> data_o == tracked_data_q);
  p_ahead: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            tracked_q |-> ahead_q < level_q);

endmodule

bind lgn_fifo lgn_fifo_sva #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_sva (.*);
