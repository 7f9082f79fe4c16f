// RAM wrapper test over flop and macro mappings
module tb_ram_sp;

  localparam int unsigned NumRams = 8;

  logic clk = 0;
  int unsigned checks[NumRams];
  int unsigned errors[NumRams];
  logic [NumRams-1:0] done;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 100000) $fatal(1, "watchdog: test did not finish");
  end

  // Mappings: code RAM, snapshot, context columns, record buffer, two
  // narrow macro shapes and two flop arrays, one of them 24 deep
  ram_sp_driver #(
      .Depth(16384),
      .Width(32)
  ) u_code (
      .clk_i(clk),
      .checks_o(checks[0]),
      .errors_o(errors[0]),
      .done_o(done[0])
  );
  ram_sp_driver #(
      .Depth(10240),
      .Width(32)
  ) u_snap (
      .clk_i(clk),
      .checks_o(checks[1]),
      .errors_o(errors[1]),
      .done_o(done[1])
  );
  ram_sp_driver #(
      .Depth(64),
      .Width(1000)
  ) u_ctx (
      .clk_i(clk),
      .checks_o(checks[2]),
      .errors_o(errors[2]),
      .done_o(done[2])
  );
  ram_sp_driver #(
      .Depth(256),
      .Width(256)
  ) u_rec (
      .clk_i(clk),
      .checks_o(checks[3]),
      .errors_o(errors[3]),
      .done_o(done[3])
  );
  ram_sp_driver #(
      .Depth(200),
      .Width(48)
  ) u_narrow (
      .clk_i(clk),
      .checks_o(checks[4]),
      .errors_o(errors[4]),
      .done_o(done[4])
  );
  ram_sp_driver #(
      .Depth(100),
      .Width(70)
  ) u_mid (
      .clk_i(clk),
      .checks_o(checks[5]),
      .errors_o(errors[5]),
      .done_o(done[5])
  );
  ram_sp_driver #(
      .Depth(64),
      .Width(40)
  ) u_flops (
      .clk_i(clk),
      .checks_o(checks[6]),
      .errors_o(errors[6]),
      .done_o(done[6])
  );
  ram_sp_driver #(
      .Depth(24),
      .Width(40)
  ) u_flops_24 (
      .clk_i(clk),
      .checks_o(checks[7]),
      .errors_o(errors[7]),
      .done_o(done[7])
  );

  initial begin
    int unsigned total_checks, total_errors;
    wait (&done);
    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < NumRams; i++) begin
      total_checks += checks[i];
      total_errors += errors[i];
      if (checks[i] == 0) begin
        total_errors++;
        $error("ram %0d made no checks", i);
      end
    end
    if (total_errors == 0) $display("TEST PASSED checks=%0d", total_checks);
    else $display("TEST FAILED errors=%0d", total_errors);
    $finish;
  end

endmodule
