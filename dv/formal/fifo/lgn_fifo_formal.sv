// Formal harness of lgn_fifo
module lgn_fifo_formal #(
    parameter int unsigned Width = 4,
    parameter int unsigned Depth = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_i,
    input logic [Width-1:0] data_i,
    input logic             pop_i,
    input logic             mark_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic [Width-1:0] data;
  logic empty, full, overflow;
  logic [CountW-1:0] count;

  lgn_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (push_i),
      .data_i    (data_i),
      .pop_i     (pop_i),
      .data_o    (data),
      .empty_o   (empty),
      .full_o    (full),
      .overflow_o(overflow),
      .count_o   (count)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // Occupancy kept from the ports alone
  logic accept_push, accept_pop;
  logic [CountW-1:0] level_q;

  assign accept_pop = pop_i && level_q != '0;
  assign accept_push = push_i && (level_q != CountW'(Depth) || accept_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) level_q <= '0;
    else level_q <= level_q + CountW'(accept_push) - CountW'(accept_pop);
  end

  // One tracked entry
  logic tracked_q, done_q;
  logic [Width-1:0] tracked_data_q;
  logic [CountW-1:0] ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      done_q <= 1'b0;
      tracked_data_q <= '0;
      ahead_q <= '0;
    end else if (!tracked_q && !done_q) begin
      if (accept_push && mark_i) begin
        tracked_q <= 1'b1;
        tracked_data_q <= data_i;
        ahead_q <= level_q - CountW'(accept_pop);
      end
    end else if (tracked_q && accept_pop) begin
      if (ahead_q == '0) begin
        tracked_q <= 1'b0;
        done_q <= 1'b1;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_ni && !init_q) begin
      p_count: assert (count == level_q);
      p_empty: assert (empty == (level_q == '0));
      p_full: assert (full == (level_q == CountW'(Depth)));
      p_overflow: assert (overflow == (push_i && !accept_push));
      p_order: assert (!(tracked_q && ahead_q == '0) || data == tracked_data_q);
      p_ahead: assert (!tracked_q || ahead_q < level_q);
    end
  end

endmodule
