// Testbench clock, cycle count and cycle watchdog (+WATCHDOG=N)
module lgn_dv_clock #(
    parameter longint DefaultWatchdog = 3_000_000,
    // Name of the bench in a shared Verilator model, where the clock runs only
    // when +BENCH names it
    parameter string Bench = ""
) (
    output logic   clk,
    output longint cycle
);
  longint watchdog_cycles;

  function automatic bit bench_selected();
    string name;
    return Bench == "" || !$value$plusargs("BENCH=%s", name) || name == Bench;
  endfunction

  initial begin
    clk = 0;
    if (bench_selected()) forever #1 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = DefaultWatchdog;
    wait (cycle >= watchdog_cycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog: %0d cycles without the test finishing", watchdog_cycles);
  end
endmodule
