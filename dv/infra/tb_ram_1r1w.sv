// Two-port RAM wrapper and RAM FIFO test over flop and macro mappings
module tb_ram_1r1w;

  localparam int unsigned NumRams = 4;
  localparam int unsigned NumFifos = 3;

  logic clk = 0;
  logic rst_n = 0;
  int unsigned ram_checks[NumRams], ram_errors[NumRams];
  int unsigned fifo_checks[NumFifos], fifo_errors[NumFifos];
  logic [NumRams-1:0] ram_done;
  logic [NumFifos-1:0] fifo_done;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 100000) $fatal(1, "watchdog: test did not finish");
  end

  // RAMs: the dump FIFO shape (one row of 17 macros), three rows with a
  // short last row, two rows of one column, and a flop array
  ram_1r1w_driver #(
      .Depth(8),
      .Width(765)
  ) u_dump (
      .clk_i(clk),
      .checks_o(ram_checks[0]),
      .errors_o(ram_errors[0]),
      .done_o(ram_done[0])
  );
  ram_1r1w_driver #(
      .Depth(70),
      .Width(100)
  ) u_rows (
      .clk_i(clk),
      .checks_o(ram_checks[1]),
      .errors_o(ram_errors[1]),
      .done_o(ram_done[1])
  );
  ram_1r1w_driver #(
      .Depth(64),
      .Width(46)
  ) u_column (
      .clk_i(clk),
      .checks_o(ram_checks[2]),
      .errors_o(ram_errors[2]),
      .done_o(ram_done[2])
  );
  ram_1r1w_driver #(
      .Depth(24),
      .Width(64)
  ) u_flops (
      .clk_i(clk),
      .checks_o(ram_checks[3]),
      .errors_o(ram_errors[3]),
      .done_o(ram_done[3])
  );

  // FIFOs against lgn_fifo: the dump FIFO, a flop one and a deep one
  fifo_ram_driver #(
      .Width(765),
      .Depth(8)
  ) u_fifo_dump (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(fifo_checks[0]),
      .errors_o(fifo_errors[0]),
      .done_o(fifo_done[0])
  );
  fifo_ram_driver #(
      .Width(16),
      .Depth(3)
  ) u_fifo_flops (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(fifo_checks[1]),
      .errors_o(fifo_errors[1]),
      .done_o(fifo_done[1])
  );
  fifo_ram_driver #(
      .Width(100),
      .Depth(48)
  ) u_fifo_deep (
      .clk_i(clk),
      .rst_ni(rst_n),
      .checks_o(fifo_checks[2]),
      .errors_o(fifo_errors[2]),
      .done_o(fifo_done[2])
  );

  initial begin
    int unsigned checks, errors;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1;
    wait (&ram_done && &fifo_done);
    checks = 0;
    errors = 0;
    for (int unsigned i = 0; i < NumRams; i++) begin
      checks += ram_checks[i];
      errors += ram_errors[i];
      if (ram_checks[i] < 1000) begin
        errors++;
        $error("ram %0d: only %0d reads checked", i, ram_checks[i]);
      end
    end
    for (int unsigned i = 0; i < NumFifos; i++) begin
      checks += fifo_checks[i];
      errors += fifo_errors[i];
    end
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
