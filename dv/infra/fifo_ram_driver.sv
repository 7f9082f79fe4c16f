// Random pushes and pops on lgn_fifo_ram and on the flop FIFO lgn_fifo,
// whose outputs must agree in every cycle
module fifo_ram_driver #(
    parameter int unsigned Width = 16,
    parameter int unsigned Depth = 4,
    parameter int unsigned Ops   = 6000
) (
    input logic clk_i,
    input logic rst_ni,
    output int unsigned checks_o,
    output int unsigned errors_o,
    output logic done_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic push, pop;
  logic [Width-1:0] data;
  logic [Width-1:0] head, ref_head;
  logic empty, full, overflow, ref_empty, ref_full, ref_overflow;
  logic [CountW-1:0] count, ref_count;

  lgn_fifo_ram #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (push),
      .data_i    (data),
      .pop_i     (pop),
      .data_o    (head),
      .empty_o   (empty),
      .full_o    (full),
      .overflow_o(overflow),
      .count_o   (count)
  );

  lgn_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_ref (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (push),
      .data_i    (data),
      .pop_i     (pop),
      .data_o    (ref_head),
      .empty_o   (ref_empty),
      .full_o    (ref_full),
      .overflow_o(ref_overflow),
      .count_o   (ref_count)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  int unsigned drops, bypasses, delayed_heads;

  initial begin
    int unsigned push_pct, pop_pct;
    logic first, second;
    drops = 0;
    bypasses = 0;
    delayed_heads = 0;
    checks_o = 0;
    errors_o = 0;
    done_o = 0;
    push = 0;
    pop = 0;
    data = '0;
    first = 0;
    second = 0;
    @(posedge rst_ni);

    for (int unsigned op = 0; op < Ops; op++) begin
      // Phases that fill, drain and hold the FIFO near empty
      case ((op / 500) % 3)
        0: begin
          push_pct = 70;
          pop_pct  = 30;
        end
        1: begin
          push_pct = 30;
          pop_pct  = 70;
        end
        default: begin
          push_pct = 50;
          pop_pct  = 50;
        end
      endcase

      @(negedge clk_i);
      push = ($urandom_range(99) < push_pct);
      data = random_word();
      // Pops only when the head is there, as the arbiter does
      pop  = !ref_empty && ($urandom_range(99) < pop_pct);

      // Outputs as they stand before the edge
      @(posedge clk_i);
      checks_o++;
      if ({empty, full, overflow, count} !== {ref_empty, ref_full, ref_overflow, ref_count}) begin
        errors_o++;
        $error("fifo %0dx%0d: flags %b %b %b count %0d, expected %b %b %b %0d", Depth, Width,
               empty, full, overflow, count, ref_empty, ref_full, ref_overflow, ref_count);
      end
      drops += ref_overflow;
      bypasses += push && (ref_count == CountW'(pop));

      // Pushes that reach the head two cycles after the push: they stay at
      // the head, or land second behind a head popped in the next cycle
      delayed_heads += (first && !pop) || (second && pop);
      first = push && !ref_overflow && (ref_count == CountW'(pop));
      second = push && !ref_overflow && (ref_count == CountW'(1 + pop));
      if (!ref_empty && head !== ref_head) begin
        errors_o++;
        $error("fifo %0dx%0d: head %h, expected %h", Depth, Width, head, ref_head);
      end
    end

    checks_o++;
    if (drops == 0 || bypasses == 0 || delayed_heads == 0) begin
      errors_o++;
      $error("fifo %0dx%0d: %0d drops, %0d pushes to the head and %0d two cycles later", Depth,
             Width, drops, bypasses, delayed_heads);
    end

    @(negedge clk_i);
    push = 0;
    pop = 0;
    done_o = 1;
  end

endmodule
