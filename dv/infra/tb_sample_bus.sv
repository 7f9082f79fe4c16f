// Sample bus test: regular, early and late strobes, sample index and slots,
// with a reset in mid-traffic, for a two-band and a one-band build
module tb_sample_bus;
  import lgn_pkg::*;

  localparam int unsigned CondLatency = 6;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned ResetAt = 23001;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = !clk;

  logic strobe, cond_valid;
  iq4_t [MaxBands-1:0] cond;
  logic [CondLatency-1:0] strobe_delay;
  sample_bus_t bus[2];
  logic [SlotW-1:0] slot[2];
  logic slot_valid[2], timing_error[2];

  lgn_sample_bus #(
      .NumBands(2)
  ) u_dual (
      .clk_i(clk),
      .rst_ni(rst_n),
      .strobe_i(strobe),
      .cond_valid_i(cond_valid),
      .cond_i(cond),
      .bus_o(bus[0]),
      .slot_o(slot[0]),
      .slot_valid_o(slot_valid[0]),
      .timing_error_o(timing_error[0])
  );

  lgn_sample_bus #(
      .NumBands(1)
  ) u_single (
      .clk_i(clk),
      .rst_ni(rst_n),
      .strobe_i(strobe),
      .cond_valid_i(cond_valid),
      .cond_i(cond),
      .bus_o(bus[1]),
      .slot_o(slot[1]),
      .slot_valid_o(slot_valid[1]),
      .timing_error_o(timing_error[1])
  );

  // Strobes: mostly every eighth cycle, with early and late ones. The
  // conditioned sample follows each strobe after a fixed delay.
  int unsigned countdown = 8;

  always @(negedge clk) begin
    if (!rst_n) begin
      strobe <= 0;
      strobe_delay <= '0;
      countdown = $urandom_range(1, 8);
    end else begin
      countdown--;
      if (countdown == 0) begin
        strobe <= 1;
        case ($urandom_range(
            19
        ))
          0, 1: countdown = $urandom_range(1, 7);
          2, 3: countdown = $urandom_range(9, 24);
          default: countdown = 8;
        endcase
      end else begin
        strobe <= 0;
      end
      strobe_delay <= {strobe_delay[CondLatency-2:0], strobe};
    end
    cond <= $bits(cond)'($urandom());
  end

  assign cond_valid = strobe_delay[CondLatency-1];

  // Model
  int unsigned checks = 0, errors = 0;
  longint unsigned cycle = 0;
  longint unsigned since_strobe, since_sample;
  logic strobe_seen, error_due, sample_seen;
  sample_index_t index;
  iq4_t [MaxBands-1:0] held;
  int unsigned early = 0, late = 0, cut = 0;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Cycles + 1000) $fatal(1, "watchdog: test did not finish");
    if (!rst_n) begin
      strobe_seen = 0;
      error_due = 0;
      sample_seen = 0;
      index = 0;
      since_strobe = 0;
      since_sample = 0;
    end else begin
      for (int unsigned build = 0; build < 2; build++) begin
        logic expected_valid;
        expected_valid = sample_seen && since_sample < 8;
        checks++;
        if (timing_error[build] !== error_due)
          fail($sformatf(
               "build %0d: timing_error %b, expected %b", build, timing_error[build], error_due));
        if (slot_valid[build] !== expected_valid || bus[build].valid !== expected_valid)
          fail($sformatf(
               "build %0d: slot_valid %b bus.valid %b, expected %b",
               build,
               slot_valid[build],
               bus[build].valid,
               expected_valid
               ));
        if (expected_valid) begin
          checks++;
          if (slot[build] !== SlotW'(since_sample))
            fail($sformatf("build %0d: slot %0d, expected %0d", build, slot[build], since_sample));
          if (bus[build].index !== index - 1)
            fail($sformatf("build %0d: index %0d, expected %0d", build, bus[build].index, index - 1
                 ));
          if (bus[build].band[0] !== held[0])
            fail($sformatf("build %0d: L1 %h, expected %h", build, bus[build].band[0], held[0]));
          if (bus[build].band[1] !== (build == 0 ? held[1] : iq4_t'(0)))
            fail($sformatf("build %0d: L5 %h", build, bus[build].band[1]));
        end
      end

      // Strobe period check, reported in the next cycle
      error_due = 0;
      if (strobe) begin
        if (strobe_seen && since_strobe != 8) begin
          error_due = 1;
          if (since_strobe < 8) early++;
          else late++;
        end
        strobe_seen  = 1;
        since_strobe = 1;
      end else begin
        since_strobe++;
      end

      // Bus load
      if (cond_valid) begin
        if (sample_seen && since_sample < 7) cut++;
        sample_seen = 1;
        since_sample = 0;
        held = cond;
        index++;
      end else begin
        since_sample++;
      end
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1;
    wait (cycle == ResetAt);
    @(negedge clk) rst_n = 0;
    repeat (2) @(posedge clk);
    @(negedge clk) rst_n = 1;
    wait (cycle == Cycles);
    checks++;
    if (early < 100 || late < 100 || cut < 50)
      fail($sformatf("too few cases: %0d early, %0d late, %0d cut", early, late, cut));
    $display("sample_bus: %0d early, %0d late strobes, %0d samples cut short", early, late, cut);
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
