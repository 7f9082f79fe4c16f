// Dump arbiter test: random pushes from every bank, backpressure from
// tracking, overflow bursts and a reset in mid-traffic, against a cycle model
module tb_dump_arb;
  import lgn_pkg::*;

  localparam int unsigned NumChannels = 64;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned FifoDepth = 8;
  // With +saturate the run fills the overflow backlog to its limit instead
  localparam int unsigned NormalCycles = 40000;
  localparam int unsigned SaturateCycles = 90000;
  localparam int unsigned ResetAt = 17000;

  logic saturate;
  int unsigned cycles;
  int unsigned max_pending = 0;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = !clk;

  logic [NumBanks-1:0] push;
  epoch_dump_t [NumBanks-1:0] push_dump;
  logic [NumChannels-1:0] record_en;
  logic dump_valid, dump_ready, rec_valid, overflow;
  epoch_dump_t dump;

  lgn_dump_arb #(
      .NumChannels(NumChannels)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .dump_valid_i(push),
      .dump_i(push_dump),
      .dump_valid_o(dump_valid),
      .dump_o(dump),
      .dump_ready_i(dump_ready),
      .rec_valid_o(rec_valid),
      .overflow_o(overflow)
  );

  // Model state
  epoch_dump_t queue[NumBanks][$];
  logic model_valid;
  epoch_dump_t model_dump;
  int unsigned model_hold, model_last, model_pending;
  logic model_overflow;
  longint unsigned last_transfer;

  int unsigned checks = 0, errors = 0;
  longint unsigned cycle = 0;
  int unsigned drops = 0, transfers = 0, records = 0, pulses = 0, stalls = 0;
  int unsigned serial = 0;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic epoch_dump_t random_dump(int unsigned bank);
    logic [$bits(epoch_dump_t)-1:0] bits;
    epoch_dump_t value;
    for (int unsigned word = 0; word < $bits(epoch_dump_t); word += 32) begin
      bits = (bits << 32) | $bits(epoch_dump_t)'($urandom());
    end
    value = epoch_dump_t'(bits);
    value.chan = ChanW'(bank * 8 + $urandom_range(7));
    value.index = 64'(serial);
    value.record_en = record_en[value.chan];
    return value;
  endfunction

  // Stimulus on the falling edge. Phases: light traffic, bursts that
  // overflow, heavy backpressure.
  int unsigned push_pct, ready_pct;

  always @(negedge clk) begin
    if (saturate) begin
      push_pct  = (cycle < 12000) ? 100 : 0;
      ready_pct = (cycle < 12000) ? 0 : 100;
    end else
      case ((cycle / 2500) % 4)
        0: begin
          push_pct  = 2;
          ready_pct = 100;
        end
        1: begin
          push_pct  = 30;
          ready_pct = 100;
        end
        2: begin
          push_pct  = 5;
          ready_pct = 20;
        end
        default: begin
          push_pct  = 12;
          ready_pct = 60;
        end
      endcase
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      push[bank] <= rst_n && ($urandom_range(99) < push_pct);
      serial++;
      push_dump[bank] <= random_dump(bank);
    end
    dump_ready <= ($urandom_range(99) < ready_pct);
    if ($urandom_range(499) == 0) record_en <= {$urandom(), $urandom()};
  end

  // Model and checks on the rising edge, before the design updates
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycles + 1000) $fatal(1, "watchdog: test did not finish");

    if (!rst_n) begin
      foreach (queue[bank]) queue[bank].delete();
      model_valid = 0;
      model_hold = 0;
      model_last = NumBanks - 1;
      model_pending = 0;
      model_overflow = 0;
      last_transfer = 0;
    end else begin
      logic transfer, load, expected_record;
      int unsigned pick, new_drops;
      logic [NumBanks-1:0] popped;

      // Outputs of this cycle
      checks++;
      if (dump_valid !== model_valid)
        fail($sformatf("valid %b, expected %b", dump_valid, model_valid));
      if ((model_valid || model_hold != 0) && dump !== model_dump)
        fail($sformatf(
             "dump chan %0d index %0d, expected chan %0d index %0d",
             dump.chan,
             dump.index,
             model_dump.chan,
             model_dump.index
             ));
      transfer = model_valid && dump_ready;
      expected_record = transfer && model_dump.record_en;
      if (rec_valid !== expected_record)
        fail($sformatf("rec_valid %b, expected %b", rec_valid, expected_record));
      if (overflow !== model_overflow)
        fail($sformatf("overflow %b, expected %b", overflow, model_overflow));
      pulses += overflow;
      if (transfer) begin
        checks++;
        if (transfers != 0 && cycle - last_transfer < 4)
          fail($sformatf("transfer %0d cycles after the previous", cycle - last_transfer));
        last_transfer = cycle;
        transfers++;
        records += expected_record;
      end
      if (model_valid && !dump_ready) stalls++;

      // Arbitration on the queues as they stand at the start of the cycle
      load   = 0;
      pick   = 0;
      popped = '0;
      if (!model_valid && model_hold == 0) begin
        for (int unsigned step = 1; step <= NumBanks; step++) begin
          int unsigned bank;
          bank = (model_last + step) % NumBanks;
          if (queue[bank].size() != 0) begin
            load = 1;
            pick = bank;
            break;
          end
        end
      end

      // Pushes: a full FIFO takes a push only when it is popped in the same cycle
      new_drops = 0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (push[bank]) begin
          if (queue[bank].size() < FifoDepth || (load && pick == bank)) begin
            queue[bank].push_back(push_dump[bank]);
          end else begin
            new_drops++;
            drops++;
          end
        end
      end

      // Next state
      if (transfer) begin
        model_valid = 0;
        model_hold  = 2;
      end else if (load) begin
        model_valid = 1;
        model_dump  = queue[pick].pop_front();
        model_last  = pick;
      end
      if (!transfer && !load && model_hold != 0) model_hold--;

      model_pending += new_drops;
      if (model_pending > 65535) model_pending = 65535;
      if (model_pending > max_pending) max_pending = model_pending;
      model_overflow = (model_pending != 0);
      if (model_pending != 0) model_pending--;
    end
  end

  initial begin
    saturate = $test$plusargs("saturate");
    cycles = saturate ? SaturateCycles : NormalCycles;
    record_en = {$urandom(), $urandom()};
    push = '0;
    dump_ready = 0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1;
    if (!saturate) begin
      wait (cycle == ResetAt);
      @(negedge clk) rst_n = 0;
      repeat (2) @(posedge clk);
      @(negedge clk) rst_n = 1;
    end
    wait (cycle == cycles);
    checks++;
    if (saturate && (max_pending != 65535 || model_pending != 0))
      fail($sformatf("backlog reached %0d and ended at %0d", max_pending, model_pending));
    if (!saturate && (drops < 20 || transfers < 2000 || records < 200 || stalls < 1000))
      fail($sformatf(
           "too little traffic: %0d drops, %0d transfers, %0d records, %0d stalls",
           drops,
           transfers,
           records,
           stalls
           ));
    $display("dump_arb: %0d transfers, %0d records, %0d drops, %0d overflow pulses", transfers,
             records, drops, pulses);
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
