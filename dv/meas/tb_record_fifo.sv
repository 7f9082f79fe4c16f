// Record FIFO test: random records offered with random beat gaps, a reader at a
// random pace that fills the FIFO to overrun and drains it, enable toggles and a
// reset in mid-traffic. Every record read must be the next record taken, bit for bit.
module tb_record_fifo;
  timeunit 1ns; timeprecision 1ps;
  import lgn_pkg::*;
  import lgn_meas_pkg::*;

  localparam int unsigned WordsPerRecord = RecordBytes / 4;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = !clk;

  logic run, req_valid = 0, take, drop;
  logic beat_valid = 0, beat_last = 0, beat_ready;
  logic [AxiDataW-1:0] beat_data = '0;
  reg_req_t req = '0;
  reg_rsp_t rsp;
  logic meas_record, overrun;

  lgn_record_fifo u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .run_o        (run),
      .req_valid_i  (req_valid),
      .take_o       (take),
      .drop_o       (drop),
      .beat_valid_i (beat_valid),
      .beat_data_i  (beat_data),
      .beat_last_i  (beat_last),
      .beat_ready_o (beat_ready),
      .reg_req_i    (req),
      .reg_rsp_o    (rsp),
      .meas_record_o(meas_record),
      .overrun_o    (overrun)
  );

  int unsigned checks = 0, errors = 0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle++;

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  // Records taken and not yet read, in order, and the event counts
  record_t taken_q[$];
  int unsigned offered = 0, taken = 0, dropped = 0, meas_taken = 0, meas_events = 0;
  int unsigned overrun_events = 0, records_read = 0;
  int gap_percent = 30;
  bit builder_on = 0;

  function automatic record_t random_record();
    record_t record;
    for (int k = 0; k < RecordBits / 32; k++) record[k*32+:32] = $urandom();
    record[7:0] = ($urandom_range(0, 3) == 0) ? KindMeas : KindDump;
    return record;
  endfunction

  // Record builder: offers a record, streams it when taken, forgets it when dropped
  always @(posedge clk) begin
    if (rst_n) begin
      if (take) taken++;
      if (drop) dropped++;
      if (meas_record) meas_events++;
      if (overrun) overrun_events++;
    end
  end

  initial begin
    forever begin
      record_t record;
      @(negedge clk);
      if (!rst_n || !builder_on) continue;
      record = random_record();
      req_valid = 1;
      offered++;
      do @(posedge clk); while (rst_n && !take && !drop);
      if (!rst_n) begin
        @(negedge clk);
        req_valid = 0;
        continue;
      end
      if (drop) begin
        @(negedge clk);
        req_valid = 0;
        continue;
      end
      taken_q.push_back(record);
      if (record[7:0] == KindMeas) meas_taken++;
      @(negedge clk);
      req_valid = 0;
      for (int b = 0; b < BeatsPerRecord && rst_n; b++) begin
        while ($urandom_range(0, 99) < gap_percent) @(negedge clk);
        beat_valid = 1;
        beat_data  = record[b*AxiDataW+:AxiDataW];
        beat_last  = (b == BeatsPerRecord - 1);
        do @(posedge clk); while (rst_n && !beat_ready);
        @(negedge clk);
        beat_valid = 0;
        beat_last  = 0;
      end
    end
  end

  // Register access on the unit's port, held until its answer
  task automatic access (logic write, logic [11:0] offset, logic [31:0] wdata,
                         output logic [31:0] rdata, output logic error);
    int waited;
    @(negedge clk);
    req = '{valid: 1'b1, write: write, addr: RegionMeasDma | RegAddrW'(offset), wdata: wdata};
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!rsp.ready && waited < RegAnswerCycles + 2);
    check(rsp.ready, $sformatf("no answer at 0x%03h", offset));
    rdata = rsp.rdata;
    error = rsp.error;
    @(negedge clk);
    req = '0;
  endtask

  task automatic read_status(output int unsigned count, output int unsigned word, output bit flag);
    logic [31:0] value;
    logic error;
    access (0, RegFifoStatus, '0, value, error);
    check(!error, "FIFO_STATUS read answered an error");
    count = value[6:0];
    word  = value[12:8];
    flag  = value[16];
  endtask

  // One record through FIFO_DATA, against the oldest record taken
  task automatic read_record();
    record_t expected;
    logic [31:0] value;
    logic error;
    check(taken_q.size() > 0, "record read with none taken");
    expected = taken_q.pop_front();
    for (int w = 0; w < WordsPerRecord; w++) begin
      access (0, RegFifoData, '0, value, error);
      check(!error && value == expected[w*32+:32], $sformatf(
            "record %0d word %0d: 0x%08h error %0b, expected 0x%08h",
            records_read,
            w,
            value,
            error,
            expected[w*32+:32]
            ));
    end
    records_read++;
  endtask

  // Wait until every record taken has its last line in the RAM
  task automatic settle();
    builder_on = 0;
    repeat (80) @(negedge clk);
  endtask

  task automatic check_counts(string phase);
    int unsigned count, word;
    bit flag;
    logic [31:0] value;
    logic error;
    read_status(count, word, flag);
    check(count == taken_q.size() && word == 0, $sformatf(
          "%s: COUNT %0d WORD %0d, expected %0d and 0", phase, count, word, taken_q.size()));
    check(flag == (dropped > 0), $sformatf("%s: OVERRUN %0b after %0d drops", phase, flag, dropped
          ));
    access (0, RegFifoDropCount, '0, value, error);
    check(!error && value == dropped, $sformatf(
          "%s: DROP_COUNT %0d, %0d drops", phase, value, dropped));
    check(overrun_events == dropped, $sformatf(
          "%s: %0d overrun events, %0d drops", phase, overrun_events, dropped));
    check(meas_events == meas_taken, $sformatf(
          "%s: %0d measurement events, %0d taken", phase, meas_events, meas_taken));
  endtask

  task automatic reset_counts();
    logic [31:0] value;
    logic error;
    taken_q.delete();
    taken = 0;
    dropped = 0;
    meas_taken = 0;
    meas_events = 0;
    overrun_events = 0;
  endtask

  initial begin
    logic [31:0] value;
    logic error;
    int unsigned count, word;
    bit flag;

    repeat (3) @(negedge clk);
    rst_n = 1;

    // Registers after reset, an empty read and refused writes
    read_status(count, word, flag);
    check(count == 0 && word == 0 && !flag, "FIFO_STATUS after reset");
    access (0, RegFifoData, '0, value, error);
    check(error && value == 0, "FIFO_DATA read while empty");
    access (1, RegFifoData, 32'h1, value, error);
    check(error, "FIFO_DATA write");
    access (0, RegFifoCtrl, '0, value, error);
    check(!error && value == 0, "FIFO_CTRL after reset");
    access (0, 12'h090, '0, value, error);
    check(error, "unassigned offset");

    // Disabled: nothing is taken or dropped
    builder_on = 1;
    repeat (200) @(negedge clk);
    check(taken == 0 && dropped == 0 && !run, "records taken while the FIFO is disabled");

    // Reader slower than the builder, until the FIFO overruns
    access (1, RegFifoCtrl, 32'h1, value, error);
    gap_percent = 10;
    while (dropped < 20) begin
      repeat ($urandom_range(50, 400)) @(negedge clk);
      read_status(count, word, flag);
      if (count > 0) read_record();
    end
    settle();
    check_counts("after overrun");

    // Overrun flag cleared by writing one, the drop count by any write
    access (1, RegFifoStatus, 32'h0, value, error);
    read_status(count, word, flag);
    check(flag, "OVERRUN cleared by writing zero");
    access (1, RegFifoStatus, 32'h0001_0000, value, error);
    access (1, RegFifoDropCount, 32'h0, value, error);
    read_status(count, word, flag);
    check(!flag, "OVERRUN not cleared");
    dropped = 0;
    overrun_events = 0;

    // Drain with the builder still running at a slow pace, then empty
    gap_percent = 95;
    builder_on = 1;
    while (taken_q.size() > 1) begin
      read_status(count, word, flag);
      if (count > 0) read_record();
    end
    settle();
    while (taken_q.size() > 0) read_record();
    check_counts("drained");
    access (0, RegFifoData, '0, value, error);
    check(error, "FIFO_DATA read after draining");

    // Disable with a record on the way in: it completes and stays readable
    gap_percent = 60;
    builder_on  = 1;
    wait (beat_valid);
    access (1, RegFifoCtrl, 32'h0, value, error);
    settle();
    check(taken_q.size() >= 1, "no record taken before the disable");
    while (taken_q.size() > 0) read_record();
    check_counts("after disable");

    // Reset in mid-traffic: a record streaming in and a record half read
    access (1, RegFifoCtrl, 32'h1, value, error);
    gap_percent = 20;
    builder_on  = 1;
    repeat (600) @(negedge clk);
    builder_on = 0;
    begin
      record_t head;
      head = taken_q[0];
      for (int w = 0; w < 12; w++) begin
        access (0, RegFifoData, '0, value, error);
        check(!error && value == head[w*32+:32], "word before the reset");
      end
    end
    builder_on = 1;
    wait (beat_valid);
    @(negedge clk);
    rst_n = 0;
    reset_counts();
    repeat (3) @(negedge clk);
    rst_n = 1;
    check(!run && !take && !drop && !beat_ready, "FIFO active right after reset");
    read_status(count, word, flag);
    check(count == 0 && word == 0 && !flag, "FIFO_STATUS after the reset in mid-traffic");
    access (0, RegFifoCtrl, '0, value, error);
    check(value == 0, "FIFO_CTRL after the reset in mid-traffic");

    // Traffic again after the reset
    access (1, RegFifoCtrl, 32'h1, value, error);
    gap_percent = 0;
    repeat (2000) @(negedge clk);
    settle();
    while (taken_q.size() > 0) read_record();
    check_counts("after the reset");
    check(records_read > 100, $sformatf("only %0d records read", records_read));

    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (2_000_000) @(posedge clk);
    $display("TEST FAILED watchdog");
    $fatal(1, "watchdog");
  end

endmodule
