// Unit testbench of lgn_aid_rx
`timescale 1ns / 1ps

module tb_aid_rx;

  import lgn_pkg::*;

  localparam int unsigned Depth = 8;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam logic [19:0] AidBase = 20'h07000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [127:0] tdata;
  logic tvalid;
  logic tready;
  logic tlast;
  logic aid_valid;
  aid_req_t aid;
  logic aid_ready;
  logic accept;
  logic idle_drop;
  reg_req_t req;
  reg_rsp_t rsp;

  always #1.3 clk = !clk;

  lgn_aid_rx dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tdata_i (tdata),
      .s_axis_tvalid_i(tvalid),
      .s_axis_tready_o(tready),
      .s_axis_tlast_i (tlast),
      .aid_valid_o    (aid_valid),
      .aid_o          (aid),
      .aid_ready_i    (aid_ready),
      .accept_i       (accept),
      .idle_drop_i    (idle_drop),
      .reg_req_i      (req),
      .reg_rsp_o      (rsp)
  );

  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  // Record model: the fields of a beat and the malformed rule
  function automatic aid_req_t record_of(logic [127:0] data);
    aid_req_t r;
    r.chan = data[5:0];
    r.terms.on = data[6];
    r.terms.freq = data[47:8];
    r.terms.rate = data[79:48];
    r.jerk = data[95:80];
    return r;
  endfunction

  function automatic bit reserved(logic [127:0] data);
    return data[7] || data[127:96] != 0;
  endfunction

  aid_req_t expected[$];
  int level = 0;
  bit in_record = 0;
  int malformed = 0;
  int accepted = 0;
  int dropped = 0;
  int records = 0;
  int popped = 0;
  bit ready_known = 0;
  int full_cycles = 0;

  // Stream and consumer monitor, on the same edges as the design
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      level = 0;
      in_record = 0;
      ready_known = 0;
      accepted = 0;
      dropped = 0;
      malformed = 0;
    end else begin
      automatic int push = 0;
      automatic int pop = 0;
      if (ready_known) begin
        check(tready == (level != Depth), $sformatf(
              "tready %0d with %0d records in the FIFO", tready, level));
      end else begin
        check(!tready, "tready low in the first cycle after reset");
      end
      ready_known = 1;
      if (level == Depth) full_cycles++;
      check(aid_valid == (level != 0), $sformatf("aid_valid %0d with level %0d", aid_valid, level));
      if (aid_valid && aid_ready) begin
        check(expected.size() > 0, "record out of an empty FIFO");
        if (expected.size() > 0) begin
          automatic aid_req_t e = expected.pop_front();
          check(aid == e, $sformatf("record %p, expected %p", aid, e));
        end
        pop = 1;
        popped++;
      end
      if (tvalid && tready) begin
        if (in_record) begin
          if (tlast) begin
            malformed++;
            in_record = 0;
          end
        end else if (!tlast) begin
          in_record = 1;
        end else if (reserved(tdata)) begin
          malformed++;
        end else begin
          expected.push_back(record_of(tdata));
          push = 1;
          records++;
        end
      end
      level = level + push - pop;
      if (accept) accepted++;
      if (idle_drop) dropped++;
    end
  end

  // Stream master
  int valid_pct = 80;
  int bad_pct = 0;

  function automatic logic [127:0] random_beat(bit bad);
    logic [127:0] d = {$urandom(), $urandom(), $urandom(), $urandom()};
    d[127:96] = '0;
    d[7] = 1'b0;
    if (bad) begin
      if ($urandom_range(0, 1)) d[7] = 1'b1;
      else d[96+$urandom_range(0, 31)] = 1'b1;
    end
    return d;
  endfunction

  task automatic send_beat(logic [127:0] data, logic last);
    while ($urandom_range(1, 100) > valid_pct) begin
      tvalid <= 1'b0;
      tdata <= {$urandom(), $urandom(), $urandom(), $urandom()};
      tlast <= $urandom_range(0, 1);
      @(posedge clk);
    end
    tvalid <= 1'b1;
    tdata  <= data;
    tlast  <= last;
    do @(posedge clk); while (!tready);
  endtask

  // The caller ends a burst of beats, so that tvalid is never driven twice in one step
  task automatic stop_beats();
    tvalid <= 1'b0;
    tlast  <= 1'b0;
  endtask

  task automatic send_record();
    if ($urandom_range(1, 100) <= bad_pct) begin
      if ($urandom_range(0, 1)) begin
        send_beat(random_beat(1), 1'b1);
      end else begin
        int beats = $urandom_range(2, 4);
        for (int b = 0; b < beats; b++) send_beat(random_beat($urandom_range(0, 1)), b == beats - 1);
      end
    end else begin
      send_beat(random_beat(0), 1'b1);
    end
  endtask

  // Consumer: channel control takes records at its own pace and reports decisions
  int ready_pct = 50;
  always @(posedge clk) begin
    aid_ready <= rst_n && ($urandom_range(1, 100) <= ready_pct);
    accept <= 1'b0;
    idle_drop <= 1'b0;
    if (rst_n && $urandom_range(0, 3) == 0) begin
      if ($urandom_range(0, 1)) accept <= 1'b1;
      else idle_drop <= 1'b1;
    end
  end

  // Register master
  task automatic access(input logic write, input logic [11:0] offset, input logic [31:0] wdata,
                        output logic error, output logic [31:0] rdata);
    int wait_cycles = 0;
    req.valid <= 1'b1;
    req.write <= write;
    req.addr  <= AidBase + 20'(offset);
    req.wdata <= wdata;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 64) $fatal(1, "no register answer");
    end while (!rsp.ready);
    error = rsp.error;
    rdata = rsp.rdata;
    req <= '0;
    @(posedge clk);
  endtask

  // Answer convention of the unit: data only in the answer cycle of a good read
  always @(posedge clk) begin
    if (rst_n && !(rsp.ready && req.valid && !req.write && !rsp.error)) begin
      check(rsp.rdata == 0, $sformatf("register data %08h outside a good read answer", rsp.rdata));
    end
    if (rst_n && !rsp.ready) check(!rsp.error, "error only in an answer cycle");
  end

  task automatic read_counter(logic [11:0] offset, int expect_value, string name);
    logic error;
    logic [31:0] rdata;
    access(1'b0, offset, '0, error, rdata);
    check(!error && rdata == 32'(expect_value), $sformatf(
          "%s read %0d error %0d, expected %0d", name, rdata, error, expect_value));
  endtask

  // Quiet the decisions so the counters can be compared
  bit quiet_decisions = 0;
  always @(negedge clk) if (quiet_decisions) begin
    accept <= 1'b0;
    idle_drop <= 1'b0;
  end

  task automatic drain();
    ready_pct = 100;
    repeat (40) @(posedge clk);
  endtask

  task automatic check_counters();
    quiet_decisions = 1;
    ready_pct = 0;
    repeat (4) @(posedge clk);
    read_counter(12'h004, accepted, "AID_ACCEPT_COUNT");
    read_counter(12'h008, dropped, "AID_IDLE_COUNT");
    read_counter(12'h00C, malformed, "AID_MALFORMED_COUNT");
    quiet_decisions = 0;
  endtask

  task automatic test_beats();
    for (int n = 0; n < 400; n++) begin
      if (n % 100 == 0) valid_pct = $urandom_range(20, 100);
      send_record();
    end
    stop_beats();
    drain();
    check(expected.size() == 0 && popped == records, $sformatf(
          "%0d records sent, %0d taken", records, popped));
    check_counters();
  endtask

  task automatic test_malformed();
    bad_pct = 40;
    test_beats();
    check(malformed > 50, $sformatf("%0d malformed records sent", malformed));
  endtask

  // The consumer stops, the FIFO fills and tready must fall; then it drains
  task automatic test_backpressure();
    logic error;
    logic [31:0] rdata;
    for (int round = 0; round < 6; round++) begin
      ready_pct = 0;
      valid_pct = 100;
      fork
        begin
          for (int n = 0; n < 12; n++) send_record();
          stop_beats();
        end
        begin
          repeat (60) @(posedge clk);
          check(level == Depth, $sformatf("FIFO level %0d after 12 records", level));
          access(1'b0, 12'h000, '0, error, rdata);
          check(!error && rdata == 32'h0000_0108, $sformatf("AID_STATUS %08h when full", rdata));
          ready_pct = 5 + round * 15;
        end
      join
      drain();
    end
    check(full_cycles > 300, $sformatf("FIFO full for %0d cycles", full_cycles));
    access(1'b0, 12'h000, '0, error, rdata);
    check(!error && rdata == 0, $sformatf("AID_STATUS %08h when empty", rdata));
    check(expected.size() == 0 && popped == records, "every record delivered in order");
  endtask

  // Reset in the middle of a record with records queued, and a record offered in the
  // first cycle after reset
  task automatic test_reset();
    for (int round = 0; round < 8; round++) begin
      ready_pct = 0;
      valid_pct = 100;
      repeat (3) send_record();
      tvalid <= 1'b1;
      tdata  <= random_beat(0);
      tlast  <= 1'b0;
      do @(posedge clk); while (!tready);
      #0.5 rst_n = 1'b0;
      tvalid <= 1'b0;
      repeat (3) @(posedge clk);
      check(!tready, "tready low in reset");
      // Offer a record before reset is released
      tvalid <= 1'b1;
      tdata  <= random_beat(0);
      tlast  <= 1'b1;
      @(negedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      #0.1 check(tready, "tready high one edge after reset");
      do @(posedge clk); while (!tready);
      tvalid <= 1'b0;
      ready_pct = 100;
      repeat (4) @(posedge clk);
      check(records > 0 && expected.size() == 0, "record taken after reset delivered");
      drain();
    end
    check_counters();
  endtask

  // Counter saturation, clearing and refused accesses
  task automatic test_regs();
    logic error;
    logic [31:0] rdata;
    quiet_decisions = 1;
    @(negedge clk);
    force accept = 1'b1;
    repeat (70_000) @(posedge clk);
    release accept;
    quiet_decisions = 1;
    repeat (2) @(posedge clk);
    read_counter(12'h004, 65535, "AID_ACCEPT_COUNT saturated");
    // A write of any value clears; an event in the clearing cycle is kept
    access(1'b1, 12'h004, $urandom(), error, rdata);
    check(!error, "clearing write answered OK");
    read_counter(12'h004, 0, "AID_ACCEPT_COUNT after clear");
    // The clearing write and a drop in the same cycle
    @(negedge clk);
    req <= '{valid: 1'b1, write: 1'b1, addr: AidBase + 20'h008, wdata: 32'hFFFF_FFFF};
    force idle_drop = 1'b1;
    @(posedge clk);
    #0.1 release idle_drop;
    idle_drop = 1'b0;
    check(rsp.ready && !rsp.error, "clearing write answered in one cycle");
    @(posedge clk);
    req <= '0;
    @(posedge clk);
    read_counter(12'h008, 1, "AID_IDLE_COUNT with an event in the clearing cycle");
    access(1'b1, 12'h000, 32'h1, error, rdata);
    check(error, "write of AID_STATUS answers SLVERR");
    for (int off = 16'h010; off < 16'h1000; off += 4 * $urandom_range(1, 60)) begin
      access($urandom_range(0, 1), 12'(off), $urandom(), error, rdata);
      check(error && rdata == 0, $sformatf("offset %03h answers SLVERR", off));
    end
    access(1'b0, 12'h002, '0, error, rdata);
    check(error, "unaligned read answers SLVERR");
    quiet_decisions = 0;
  endtask

  initial begin
    string name;
    tvalid = 1'b0;
    tdata = '0;
    tlast = 1'b0;
    req = '0;
    if (!$value$plusargs("TEST=%s", name)) name = "beats";
    // A record waits at the port from the first cycle after reset
    tvalid = 1'b1;
    tdata = random_beat(0);
    tlast = 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    do @(posedge clk); while (!tready);
    tvalid <= 1'b0;
    case (name)
      "beats": test_beats();
      "malformed": test_malformed();
      "backpressure": test_backpressure();
      "reset": test_reset();
      "regs": test_regs();
      default: $fatal(1, "unknown test %s", name);
    endcase
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
