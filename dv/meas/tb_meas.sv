// Unit test of lgn_meas: timebase, record builder and DMA ring writer
module tb_meas;

  import lgn_pkg::*;
  import meas_tb_pkg::*;

  localparam int unsigned NumChannels = 64;
  localparam int unsigned MinPeriod = 256;
  localparam int unsigned WalkDelay = 32;
  localparam longint unsigned Watchdog = 400000;

  // Register offsets from the interface specification
  localparam logic [19:0] Region = 20'h02000;
  localparam logic [11:0] TbCtrl = 12'h000;
  localparam logic [11:0] TbPeriod = 12'h004;
  localparam logic [11:0] TbFirstLo = 12'h008;
  localparam logic [11:0] TbFirstHi = 12'h00C;
  localparam logic [11:0] DmaCtrl = 12'h020;
  localparam logic [11:0] DmaStatus = 12'h024;
  localparam logic [11:0] RingBaseLo = 12'h028;
  localparam logic [11:0] RingBaseHi = 12'h02C;
  localparam logic [11:0] RingSize = 12'h030;
  localparam logic [11:0] WritePtr = 12'h034;
  localparam logic [11:0] ReadPtr = 12'h038;
  localparam logic [11:0] Threshold = 12'h03C;
  localparam logic [11:0] RingDropCount = 12'h040;
  localparam logic [11:0] MeasOverrunCount = 12'h044;
  localparam logic [11:0] DumpDropCount = 12'h048;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;

  // DUT ports
  sample_bus_t bus;
  logic [SlotW-1:0] slot;
  logic slot_valid;
  logic meas_latch;
  meas_shadow_t [NumChannels-1:0] shadow;
  logic rec_valid;
  epoch_dump_t dump;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  logic [3:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid, awready;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic wlast, wvalid, wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid, bready;
  logic [NumIrq-1:0] irq_event;

  lgn_meas #(
      .NumChannels(NumChannels),
      .MinPeriod  (MinPeriod),
      .WalkDelay  (WalkDelay)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bus_i          (bus),
      .slot_i         (slot),
      .slot_valid_i   (slot_valid),
      .meas_latch_o   (meas_latch),
      .shadow_i       (shadow),
      .rec_valid_i    (rec_valid),
      .dump_i         (dump),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .irq_event_o    (irq_event)
  );

  meas_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready)
  );

  // Bookkeeping
  int checks = 0;
  int errors = 0;
  longint unsigned cycle = 0;
  string test_name;

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  longint unsigned watchdog_cycles = Watchdog;
  initial void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) $fatal(1, "watchdog: test %s did not finish", test_name);
  end

  // Sample bus
  longint unsigned next_index = 0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus <= '0;
      slot <= '0;
      slot_valid <= 1'b0;
      next_index = 0;
    end else begin
      if (!slot_valid || slot == 3'd7) begin
        bus.valid <= 1'b1;
        bus.index <= next_index;
        bus.band  <= 16'($urandom);
        next_index++;
        slot <= '0;
        slot_valid <= 1'b1;
      end else begin
        slot <= slot + 1'b1;
      end
    end
  end

  // Timebase model
  bit tb_on = 1'b0;
  longint unsigned tb_next = 0;
  longint unsigned tb_period = 0;
  int meas_seen = 0;
  bit latch_expect = 1'b0;

  // Banks model: new shadows for every measurement sample
  int running_pct = 75;
  logic [63:0] running_mask = '1;
  int keep_limit = 64;
  int expected_ring_drops = 0;
  int shadow_countdown = -1;
  longint unsigned latch_index = 0;
  rec_t meas_expect[$];
  rec_t dump_expect[$];
  // Measurement count of each expected measurement record, and the count seen when each dump
  // arrived, for the ordering check
  int meas_ordinal[$];
  int dump_tag[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_countdown = -1;
    end else begin
      if (slot_valid && bus.valid && slot == '0) begin
        latch_expect = tb_on && bus.index == tb_next;
        if (latch_expect) tb_next += tb_period;
        check(meas_latch == latch_expect, $sformatf("latch %0d at %0d", meas_latch, bus.index));
        if (meas_latch) begin
          meas_seen++;
          latch_index = bus.index;
          shadow_countdown = 8;
        end
      end else if (slot_valid) begin
        check(meas_latch == latch_expect, "latch not held with its sample");
      end
      if (shadow_countdown == 0) begin
        automatic int kept = 0;
        for (int c = 0; c < NumChannels; c++) begin
          meas_shadow_t next;
          next = random_shadow(running_pct);
          if (!running_mask[c]) next.running = 1'b0;
          shadow[c] <= next;
          if (next.running) begin
            if (kept < keep_limit) begin
              meas_expect.push_back(expect_meas(next, c, next.very_early_spacing, latch_index));
              meas_ordinal.push_back(meas_seen);
            end else begin
              expected_ring_drops++;
            end
            kept++;
          end
        end
      end
      if (shadow_countdown >= 0) shadow_countdown--;
    end
  end

  // Event monitor
  int events[NumIrq];
  initial foreach (events[b]) events[b] = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NumIrq; b++) begin
        if (irq_event[b]) begin
          events[b]++;
          if (b < IrqMeasRecord || b > IrqDumpRecordDrop) begin
            errors++;
            $error("event bit %0d raised", b);
          end
        end
      end
    end
  end

  // No valid in reset
  always @(posedge clk) begin
    if (!rst_n) check(!awvalid && !wvalid, "VALID while in reset");
  end

  // AW activity after an error response or a disable
  int   aw_rises = 0;
  logic aw_prev = 1'b0;
  always @(posedge clk) begin
    if (awvalid && !aw_prev) aw_rises++;
    aw_prev <= awvalid;
  end

  // Register bus
  bit reg_busy = 1'b0;

  task automatic reg_access(input bit write, input logic [11:0] offset, input logic [31:0] wvalue,
                            output logic [31:0] rvalue, output bit error);
    while (reg_busy) @(posedge clk);
    reg_busy = 1'b1;
    reg_req.valid <= 1'b1;
    reg_req.write <= write;
    reg_req.addr  <= Region | 20'(offset);
    reg_req.wdata <= wvalue;
    do @(posedge clk); while (!reg_rsp.ready);
    rvalue = reg_rsp.rdata;
    error  = reg_rsp.error;
    reg_req.valid <= 1'b0;
    @(posedge clk);
    reg_busy = 1'b0;
  endtask

  task automatic reg_write(logic [11:0] offset, logic [31:0] value, bit expect_error = 1'b0);
    logic [31:0] unused;
    bit error;
    reg_access(1'b1, offset, value, unused, error);
    check(error == expect_error, $sformatf("write %h to %h: error %0d", value, offset, error));
  endtask

  task automatic reg_read(logic [11:0] offset, output logic [31:0] value,
                          input bit expect_error = 1'b0);
    bit error;
    reg_access(1'b0, offset, '0, value, error);
    check(error == expect_error, $sformatf("read of %h: error %0d", offset, error));
  endtask

  task automatic reg_expect(logic [11:0] offset, logic [31:0] expected, string what);
    logic [31:0] value;
    reg_read(offset, value);
    check(value == expected, $sformatf("%s: read %h, expected %h", what, value, expected));
  endtask

  // Host model
  logic [39:0] ring_base = '0;
  int unsigned ring_size = 4096;
  int unsigned host_rp = 0;
  bit host_active = 1'b0;
  int host_gap = 40;
  bit allow_skip = 1'b0;
  int skipped = 0;
  int delivered = 0;
  logic [63:0] last_meas_index = '1;
  bit dump_since_meas = 1'b0;

  task automatic check_record(logic [39:0] addr);
    rec_t got;
    rec_t want;
    bit   found;
    int   tag;
    for (int w = 0; w < 16; w++) begin
      if (!u_mem.has_word(addr + 40'(8 * w))) begin
        errors++;
        $error("record at %h word %0d never written", addr, w);
        return;
      end
      got[w*64+:64] = u_mem.read_word(addr + 40'(8 * w));
    end
    delivered++;
    checks++;
    // No dump record between two records of one measurement
    if (got[7:0] == 8'h01) begin
      if (got[127:64] == last_meas_index && dump_since_meas) begin
        errors++;
        $error("dump record inside the records of measurement %0d", last_meas_index);
      end
      last_meas_index = got[127:64];
      dump_since_meas = 1'b0;
    end else begin
      dump_since_meas = 1'b1;
    end
    if (got[7:0] == 8'h01 || got[7:0] == 8'h02) begin
      found = 1'b0;
      while (!found) begin
        if (got[7:0] == 8'h01 ? meas_expect.size() == 0 : dump_expect.size() == 0) break;
        if (got[7:0] == 8'h01) begin
          want = meas_expect.pop_front();
          void'(meas_ordinal.pop_front());
        end else begin
          want = dump_expect.pop_front();
          tag  = dump_tag.pop_front();
        end
        if (want == got) found = 1'b1;
        else if (allow_skip) skipped++;
        else break;
      end
      // A dump that arrived after a measurement sample follows that measurement's records
      if (found && got[7:0] == 8'h02 && !allow_skip && meas_ordinal.size() > 0) begin
        checks++;
        if (meas_ordinal[0] <= tag) begin
          errors++;
          $error("dump record at %h overtook the records of measurement %0d", addr,
                 meas_ordinal[0]);
        end
      end
      if (!found) begin
        errors++;
        $error("record at %h (kind %0d) does not match the model", addr, got[7:0]);
        for (int w = 0; w < 16; w++) begin
          if (got[w*64+:64] !== want[w*64+:64])
            $display("  word %0d: got %h, expected %h", w, got[w*64+:64], want[w*64+:64]);
        end
      end
    end else begin
      errors++;
      $error("record at %h has kind %h", addr, got[7:0]);
    end
  endtask

  task automatic host_poll();
    logic [31:0] write_ptr;
    reg_read(WritePtr, write_ptr);
    while (host_rp != write_ptr) begin
      check_record(ring_base + 40'(host_rp));
      host_rp = (host_rp + 128) % ring_size;
    end
    reg_write(ReadPtr, host_rp);
  endtask

  initial begin
    forever begin
      if (host_active && rst_n) host_poll();
      repeat (host_gap) @(posedge clk);
    end
  end

  // Dump source
  task automatic send_dump(int chan, bit expect_kept = 1'b1);
    epoch_dump_t next;
    next = random_dump(chan, next_index);
    @(posedge clk);
    rec_valid <= 1'b1;
    dump <= next;
    if (expect_kept) begin
      dump_expect.push_back(expect_dump(next));
      dump_tag.push_back(meas_seen);
    end
    @(posedge clk);
    rec_valid <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // Set-up helpers
  task automatic setup_ring(logic [39:0] base, int unsigned size, int unsigned threshold);
    reg_write(RingBaseLo, base[31:0]);
    reg_write(RingBaseHi, 32'(base[39:32]));
    reg_write(RingSize, size);
    reg_write(Threshold, threshold);
    ring_base = base;
    ring_size = size;
    host_rp = 0;
    u_mem.region_base = base;
    u_mem.region_size = size;
  endtask

  // The enable write is answered late in the sample that lies lead samples before the first
  task automatic start_timebase(longint unsigned period, int lead = 20);
    longint unsigned first;
    reg_write(TbPeriod, 32'(period));
    tb_period = (period < MinPeriod) ? MinPeriod : period;
    first = next_index + lead + 4;
    reg_write(TbFirstLo, first[31:0]);
    reg_write(TbFirstHi, first[63:32]);
    tb_next = first;
    while (!(bus.index == first - lead && slot == 3'd2)) @(posedge clk);
    reg_write(TbCtrl, 1);
    check(bus.index == first - lead, "enable write answered in the wrong sample");
    tb_on = 1'b1;
  endtask

  task automatic stop_timebase();
    reg_write(TbCtrl, 0);
    tb_on = 1'b0;
  endtask

  task automatic wait_meas(int count);
    int target;
    target = meas_seen + count;
    while (meas_seen < target) @(posedge clk);
    repeat (12) @(posedge clk);
  endtask

  task automatic wait_ring_idle(int limit = 20000);
    logic [31:0] status;
    int waited = 0;
    do begin
      repeat (50) @(posedge clk);
      waited += 50;
      reg_read(DmaStatus, status);
    end while (status[1:0] != 2'd0 && waited < limit);
    check(status[1:0] == 2'd0, "ring did not go idle");
  endtask

  task automatic wait_delivered(int limit = 60000);
    int waited = 0;
    while ((meas_expect.size() > 0 || dump_expect.size() > 0) && waited < limit) begin
      repeat (100) @(posedge clk);
      waited += 100;
    end
    check(meas_expect.size() == 0 && dump_expect.size() == 0, $sformatf(
          "%0d and %0d records missing", meas_expect.size(), dump_expect.size()));
  endtask

  task automatic wait_quiet(int cycles = 3000);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic expect_events(int meas_record, int threshold, int dma_error, int ring_overrun,
                               int meas_overrun, int dump_drop);
    check(events[IrqMeasRecord] == meas_record, $sformatf(
          "MEAS_RECORD events %0d, expected %0d", events[IrqMeasRecord], meas_record));
    check(events[IrqRingThreshold] == threshold, $sformatf(
          "RING_THRESHOLD events %0d, expected %0d", events[IrqRingThreshold], threshold));
    check(events[IrqDmaError] == dma_error, $sformatf(
          "DMA_ERROR events %0d, expected %0d", events[IrqDmaError], dma_error));
    check(events[IrqRingOverrun] == ring_overrun, $sformatf(
          "RING_OVERRUN events %0d, expected %0d", events[IrqRingOverrun], ring_overrun));
    check(events[IrqMeasOverrun] == meas_overrun, $sformatf(
          "MEAS_OVERRUN events %0d, expected %0d", events[IrqMeasOverrun], meas_overrun));
    check(events[IrqDumpRecordDrop] == dump_drop, $sformatf(
          "DUMP_RECORD_DROP events %0d, expected %0d", events[IrqDumpRecordDrop], dump_drop));
  endtask

  task automatic reset_pulse_init();
    #1;
    rst_n = 1'b0;
    reg_req = '0;
    rec_valid = 1'b0;
    dump = '0;
    for (int c = 0; c < NumChannels; c++) begin
      shadow[c] = '0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Scenarios
  task automatic test_meas_records();
    u_mem.aw_ready_pct = 70;
    u_mem.w_ready_pct  = 70;
    u_mem.latency_max  = 60;
    // The ring crosses a 4 GB boundary after 64 records
    setup_ring(40'h12_FFFF_E000, 65536, 0);
    reg_write(DmaCtrl, 1);
    host_active = 1'b1;
    // Every channel runs on the first measurement, about 60% on the next two
    running_pct = 100;
    start_timebase(300);
    wait_meas(1);
    running_pct = 60;
    wait_meas(2);
    stop_timebase();
    wait_delivered();
    wait_quiet(500);
    reg_expect(RingDropCount, 0, "RING_DROP_COUNT");
    reg_expect(MeasOverrunCount, 0, "MEAS_OVERRUN_COUNT");
    expect_events(3, 0, 0, 0, 0, 0);
  endtask

  task automatic test_ring_wrap();
    u_mem.aw_ready_pct = 80;
    u_mem.w_ready_pct  = 60;
    u_mem.latency_max  = 100;
    setup_ring(40'h00_8000_0000, 4096, 0);
    reg_write(DmaCtrl, 1);
    host_active = 1'b1;
    host_gap = 30;
    running_pct = 50;
    start_timebase(300);
    fork
      wait_meas(4);
      for (int d = 0; d < 80; d++) begin
        send_dump($urandom_range(63));
        repeat ($urandom_range(120)) @(posedge clk);
      end
    join
    stop_timebase();
    wait_delivered();
    wait_quiet(500);
    check(delivered > 3 * 32, $sformatf("only %0d records, no wrap", delivered));
    reg_expect(RingDropCount, 0, "RING_DROP_COUNT");
    expect_events(4, 0, 0, 0, 0, 0);
  endtask

  task automatic test_ring_full();
    logic [31:0] value;
    u_mem.aw_ready_pct = 60;
    u_mem.w_ready_pct  = 60;
    u_mem.latency_max  = 40;
    setup_ring(40'h00_0010_0000, 4096, 0);
    reg_write(DmaCtrl, 1);
    running_pct = 100;
    keep_limit  = 31;
    start_timebase(400);
    wait_meas(1);
    wait_quiet(3000);
    reg_expect(WritePtr, 31 * 128, "WRITE_PTR of a full ring");
    reg_expect(RingDropCount, 33, "RING_DROP_COUNT of a full ring");
    check(u_mem.burst_count == 31, $sformatf("%0d bursts into a full ring", u_mem.burst_count));
    check(events[IrqRingOverrun] == 33, "RING_OVERRUN events of a full ring");
    host_poll();
    check(delivered == 31, "records read from the full ring");
    // Delivery resumes once the read pointer has moved
    wait_meas(1);
    wait_quiet(3000);
    stop_timebase();
    reg_expect(WritePtr, (62 * 128) % 4096, "WRITE_PTR after the read pointer moved");
    reg_expect(RingDropCount, 66, "RING_DROP_COUNT after the second measurement");
    host_poll();
    check(delivered == 62, "records read after the read pointer moved");
    check(meas_expect.size() == 0, "records of the second measurement missing");
    check(expected_ring_drops == 66, "model drop count");
    reg_read(DmaStatus, value);
    check(value[1:0] == 2'd1 && value[2] == 1'b0, $sformatf("DMA_STATUS %h", value));
    // The read pointer never passes the write pointer or moves back
    reg_write(ReadPtr, (host_rp + 128) % 4096, 1'b1);
    reg_write(ReadPtr, (host_rp + 4096 - 128) % 4096, 1'b1);
    reg_expect(ReadPtr, host_rp, "READ_PTR after refused writes");
    // A new ring geometry clears both pointers
    reg_write(RingSize, 8192, 1'b1);
    reg_write(DmaCtrl, 0);
    wait_ring_idle();
    reg_write(RingSize, 8192);
    reg_expect(WritePtr, 0, "WRITE_PTR after a size write");
    reg_expect(ReadPtr, 0, "READ_PTR after a size write");
    // Dump records at a full ring: 63 of 70 fit in 64 slots
    ring_size = 8192;
    host_rp = 0;
    u_mem.region_size = 8192;
    reg_write(DmaCtrl, 1);
    // Gaps between the dumps leave the buffer RAM free for reads
    for (int d = 0; d < 70; d++) begin
      send_dump(d, d < 63);
      repeat (4) @(posedge clk);
    end
    wait_quiet(2500);
    reg_expect(WritePtr, 63 * 128, "WRITE_PTR after dump records");
    reg_expect(RingDropCount, 66 + 7, "RING_DROP_COUNT after dump records");
    host_poll();
    // The dump record buffer keeps flowing after those drops
    for (int d = 0; d < 5; d++) send_dump(d);
    wait_quiet(500);
    host_poll();
    check(dump_expect.size() == 0, "dump records after the full ring");
    reg_expect(DumpDropCount, 0, "DUMP_DROP_COUNT");
    expect_events(2, 0, 0, 66 + 7, 0, 0);
  endtask

  task automatic test_dump_burst();
    logic [31:0] value;
    setup_ring(40'h00_0020_0000, 16384, 0);
    reg_write(DmaCtrl, 1);
    u_mem.stall = 1'b1;
    u_mem.latency_max = 100;
    for (int d = 0; d < 64; d++) send_dump(d);
    repeat (20) @(posedge clk);
    reg_read(DmaStatus, value);
    check(value[22:16] == 7'd64, $sformatf("dump buffer holds %0d records", value[22:16]));
    reg_expect(DumpDropCount, 0, "DUMP_DROP_COUNT with 64 records");
    repeat (500) @(posedge clk);
    // Long response latency, so the eight outstanding bursts are all used
    u_mem.latency_min = 150;
    u_mem.latency_max = 250;
    u_mem.stall = 1'b0;
    u_mem.aw_ready_pct = 90;
    u_mem.w_ready_pct = 90;
    host_active = 1'b1;
    wait_delivered();
    wait_quiet(500);
    check(delivered == 64, $sformatf("%0d dump records delivered", delivered));
    check(u_mem.max_outstanding == 8, $sformatf(
          "at most %0d bursts outstanding", u_mem.max_outstanding));
    reg_expect(DumpDropCount, 0, "DUMP_DROP_COUNT");
    expect_events(0, 0, 0, 0, 0, 0);
  endtask

  task automatic test_write_error();
    logic [31:0] value;
    int resp;
    bit early;
    int rises;
    int meas_before;
    if (!$value$plusargs("RESP=%d", resp)) resp = 2;
    early = $test$plusargs("EARLY");
    u_mem.latency_min = 40;
    u_mem.latency_max = 80;
    setup_ring(40'h00_0030_0000, 16384, 0);
    u_mem.error_addr  = 40'h00_0030_0000 + 40'(5 * 128);
    u_mem.error_resp  = 2'(resp);
    u_mem.error_armed = 1'b1;
    reg_write(DmaCtrl, 1);
    running_pct = 100;
    start_timebase(400);
    wait (u_mem.last_error_cycle != 0);
    check(u_mem.outstanding > 1, $sformatf("%0d outstanding at the error", u_mem.outstanding));
    if (early) begin
      // Software re-enables while the ring still collects responses
      reg_write(DmaCtrl, 1);
      check(u_mem.outstanding > 0, "no response outstanding at the early enable");
      reg_read(DmaStatus, value);
      check(value[2] == 1'b0 && value[1:0] == 2'd2, $sformatf("DMA_STATUS %h", value));
      wait (u_mem.outstanding == 0);
      repeat (10) @(posedge clk);
      reg_expect(WritePtr, 5 * 128, "WRITE_PTR after the early enable");
      reg_expect(DmaCtrl, 1, "DMA_CTRL after the early enable");
    end else begin
      repeat (2) @(posedge clk);
      rises = aw_rises;
      wait_ring_idle();
      check(aw_rises == rises, "new burst issued after the error");
      check(u_mem.outstanding == 0, "responses not collected");
      reg_expect(WritePtr, 5 * 128, "WRITE_PTR after the error");
      reg_read(DmaStatus, value);
      check(value[2] == 1'b1 && value[5:4] == 2'(resp), $sformatf("DMA_STATUS %h", value));
      reg_expect(DmaCtrl, 0, "DMA_CTRL after the error");
    end
    host_poll();
    check(delivered == 5, $sformatf("%0d records before the failed one", delivered));
    meas_expect.delete();
    meas_ordinal.delete();
    // Writing resumes at the failed slot
    u_mem.latency_min = 1;
    u_mem.latency_max = 30;
    if (!early) begin
      reg_write(DmaCtrl, 1);
      reg_read(DmaStatus, value);
      check(value[2] == 1'b0, "error flag not cleared by the enable");
    end
    meas_before = meas_seen;
    host_active = 1'b1;
    rises = aw_rises;
    wait (aw_rises > rises);
    check(awaddr == 40'h00_0030_0000 + 40'(5 * 128), $sformatf("restart at %h", awaddr));
    wait_meas(1);
    stop_timebase();
    wait_delivered();
    wait_quiet(500);
    expect_events(meas_seen - meas_before, 0, 1, 0, 0, 0);
  endtask

  task automatic test_dma_toggle();
    logic [31:0] value;
    int rises;
    u_mem.aw_ready_pct = 70;
    u_mem.w_ready_pct  = 70;
    u_mem.latency_max  = 50;
    setup_ring(40'h00_0040_0000, 65536, 0);
    reg_write(DmaCtrl, 1);
    host_active = 1'b1;
    allow_skip  = 1'b1;
    running_pct = 80;
    start_timebase(300);
    fork
      for (int d = 0; d < 150; d++) begin
        send_dump($urandom_range(63));
        repeat ($urandom_range(60)) @(posedge clk);
      end
      for (int round = 0; round < 6; round++) begin
        repeat ($urandom_range(900, 200)) @(posedge clk);
        reg_write(DmaCtrl, 0);
        repeat (3) @(posedge clk);
        rises = aw_rises;
        wait_ring_idle();
        check(aw_rises == rises, "burst issued after the disable");
        reg_read(DmaStatus, value);
        check(value[11:8] == 4'd0 && value[22:16] == 7'd0, $sformatf("DMA_STATUS %h", value));
        repeat ($urandom_range(300, 20)) @(posedge clk);
        reg_write(DmaCtrl, 1);
      end
    join
    stop_timebase();
    wait_quiet(4000);
    host_poll();
    reg_expect(WritePtr, 32'((u_mem.b_ok_count * 128) % 65536), "WRITE_PTR against responses");
    check(delivered == int'(u_mem.b_ok_count), "every acknowledged record read");
    reg_expect(RingDropCount, 0, "RING_DROP_COUNT");
    // Nothing is lost once the DMA stays on
    meas_expect.delete();
    meas_ordinal.delete();
    dump_expect.delete();
    dump_tag.delete();
    allow_skip = 1'b0;
    start_timebase(300);
    wait_meas(1);
    stop_timebase();
    wait_delivered();
  endtask

  task automatic test_reset_mid();
    logic [31:0] value;
    bit error;
    setup_ring(40'h00_0050_0000, 16384, 0);
    reg_write(DmaCtrl, 1);
    u_mem.w_ready_pct = 60;
    running_pct = 100;
    start_timebase(300);
    wait (u_mem.burst_count >= 3 && u_mem.beat_in_burst == 6 && wvalid);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check(!awvalid && !wvalid, "VALID right after reset assertion");
    repeat (5) @(posedge clk);
    // Reset released with a register access waiting in the first cycle
    tb_on = 1'b0;
    meas_expect.delete();
    meas_ordinal.delete();
    dump_expect.delete();
    dump_tag.delete();
    host_rp   = 0;
    delivered = 0;
    u_mem.clear_memory();
    reg_req.valid <= 1'b1;
    reg_req.write <= 1'b0;
    reg_req.addr <= Region | 20'(DmaStatus);
    reg_req.wdata <= '0;
    rst_n <= 1'b1;
    @(posedge clk);
    reg_busy = 1'b1;
    do @(posedge clk); while (!reg_rsp.ready);
    value = reg_rsp.rdata;
    error = reg_rsp.error;
    reg_req.valid <= 1'b0;
    @(posedge clk);
    reg_busy = 1'b0;
    check(!error && value == 32'h0, $sformatf("first DMA_STATUS %h", value));
    reg_expect(TbPeriod, MinPeriod, "TB_PERIOD after reset");
    reg_expect(WritePtr, 0, "WRITE_PTR after reset");
    reg_expect(DmaCtrl, 0, "DMA_CTRL after reset");
    reg_expect(RingSize, 4096, "RING_SIZE after reset");
    // Traffic again after the reset
    setup_ring(40'h00_0050_0000, 16384, 0);
    reg_write(DmaCtrl, 1);
    host_active = 1'b1;
    start_timebase(300);
    wait_meas(1);
    stop_timebase();
    wait_delivered();
  endtask

  task automatic test_irq_events();
    logic [31:0] value;
    setup_ring(40'h00_0060_0000, 4096, 1024);
    reg_write(DmaCtrl, 1);
    u_mem.latency_max = 30;
    // One measurement of 12 channels crosses a threshold of 8 records
    running_pct = 100;
    running_mask = 64'h0000_0F0F_0000_00F0;
    start_timebase(400);
    wait_meas(1);
    stop_timebase();
    wait_quiet(1500);
    expect_events(1, 1, 0, 0, 0, 0);
    host_poll();
    // A full ring drops 9 of 40 records
    running_mask = 64'h0000_00FF_FFFF_FFFF;
    keep_limit   = 31;
    start_timebase(400);
    wait_meas(1);
    stop_timebase();
    wait_quiet(2500);
    expect_events(2, 2, 0, 9, 0, 0);
    reg_expect(RingDropCount, 9, "RING_DROP_COUNT");
    reg_write(RingDropCount, 0);
    reg_expect(RingDropCount, 0, "RING_DROP_COUNT after clearing");
    host_poll();
    keep_limit = 64;
    // 66 dump records into a stalled memory drop 2
    reg_write(Threshold, 0);
    u_mem.stall = 1'b1;
    for (int d = 0; d < 66; d++) send_dump(d, d < 64);
    reg_expect(DumpDropCount, 2, "DUMP_DROP_COUNT");
    u_mem.stall = 1'b0;
    host_active = 1'b1;
    wait_delivered();
    expect_events(2, 2, 0, 9, 0, 2);
    // A measurement that cannot drain before the next one
    running_mask = '1;
    u_mem.stall = 1'b1;
    allow_skip = 1'b1;
    skipped = 0;
    start_timebase(300);
    wait_meas(2);
    stop_timebase();
    reg_expect(MeasOverrunCount, 1, "MEAS_OVERRUN_COUNT");
    u_mem.stall = 1'b0;
    wait_delivered();
    wait_quiet(500);
    check(skipped == 63, $sformatf("%0d records of the overrun measurement lost", skipped));
    expect_events(3, 2, 0, 9, 1, 2);
    // An error response
    host_active = 1'b0;
    wait_quiet(200);
    reg_read(WritePtr, value);
    u_mem.error_addr  = 40'h00_0060_0000 + 40'(value);
    u_mem.error_resp  = 2'b11;
    u_mem.error_armed = 1'b1;
    send_dump(7, 1'b0);
    wait_ring_idle();
    expect_events(3, 2, 1, 9, 1, 2);
    // An error on the last record of a complete walk takes its MEAS_RECORD away
    reg_write(DmaCtrl, 1);
    reg_read(WritePtr, value);
    u_mem.latency_min = 60;
    u_mem.latency_max = 80;
    u_mem.error_addr = 40'h00_0060_0000 + 40'((value + 2 * 128) % 4096);
    u_mem.error_resp = 2'b10;
    u_mem.error_armed = 1'b1;
    running_mask = 64'h8000_0000_0000_0011;
    start_timebase(400);
    wait_meas(1);
    stop_timebase();
    wait_ring_idle();
    reg_read(DmaStatus, value);
    check(value[2] == 1'b1 && value[5:4] == 2'b10, $sformatf("DMA_STATUS %h", value));
    expect_events(3, 2, 2, 9, 1, 2);
    reg_expect(MeasOverrunCount, 1, "MEAS_OVERRUN_COUNT at the end");
    reg_expect(DumpDropCount, 2, "DUMP_DROP_COUNT at the end");
  endtask

  // Aligned epochs: every channel dumps right after each measurement sample
  task automatic test_aligned();
    int measurements;
    u_mem.aw_ready_pct = 75;
    u_mem.w_ready_pct  = 75;
    u_mem.latency_max  = 100;
    setup_ring(40'h00_0080_0000, 65536, 0);
    reg_write(DmaCtrl, 1);
    host_active = 1'b1;
    running_pct = 100;
    start_timebase(600);
    for (measurements = 0; measurements < 4; measurements++) begin
      wait_meas(1);
      for (int c = 0; c < NumChannels; c++) send_dump(c);
    end
    stop_timebase();
    wait_delivered();
    wait_quiet(500);
    check(delivered == 4 * 2 * NumChannels, $sformatf("%0d records", delivered));
    reg_expect(DumpDropCount, 0, "DUMP_DROP_COUNT");
    reg_expect(RingDropCount, 0, "RING_DROP_COUNT");
    reg_expect(MeasOverrunCount, 0, "MEAS_OVERRUN_COUNT");
    expect_events(4, 0, 0, 0, 0, 0);
  endtask

  task automatic test_timebase();
    setup_ring(40'h00_0070_0000, 65536, 0);
    reg_write(DmaCtrl, 1);
    host_active = 1'b1;
    running_pct = 20;
    // Shortest lead, then a period below the minimum
    start_timebase(5, 2);
    wait_meas(2);
    // A new period applies after the measurement already scheduled
    reg_write(TbPeriod, 300);
    tb_period = 300;
    wait_meas(3);
    stop_timebase();
    repeat (3000) @(posedge clk);
    // Re-enable with a first sample far from the old schedule
    start_timebase(257, 61);
    wait_meas(2);
    stop_timebase();
    wait_delivered();
    wait_quiet(500);
    check(meas_seen == 7, $sformatf("%0d measurements", meas_seen));
    expect_events(7, 0, 0, 0, 0, 0);
  endtask

  task automatic test_registers();
    logic [31:0] value;
    // Reset values
    reg_expect(TbCtrl, 0, "TB_CTRL");
    reg_expect(TbPeriod, MinPeriod, "TB_PERIOD");
    reg_expect(TbFirstLo, 0, "TB_FIRST_LO");
    reg_expect(TbFirstHi, 0, "TB_FIRST_HI");
    reg_expect(DmaCtrl, 0, "DMA_CTRL");
    reg_expect(DmaStatus, 0, "DMA_STATUS");
    reg_expect(RingBaseLo, 0, "RING_BASE_LO");
    reg_expect(RingBaseHi, 0, "RING_BASE_HI");
    reg_expect(RingSize, 4096, "RING_SIZE");
    reg_expect(WritePtr, 0, "WRITE_PTR");
    reg_expect(ReadPtr, 0, "READ_PTR");
    reg_expect(Threshold, 0, "RING_THRESHOLD");
    reg_expect(RingDropCount, 0, "RING_DROP_COUNT");
    reg_expect(MeasOverrunCount, 0, "MEAS_OVERRUN_COUNT");
    reg_expect(DumpDropCount, 0, "DUMP_DROP_COUNT");
    // Read-only and unassigned offsets
    reg_write(DmaStatus, 1, 1'b1);
    reg_write(WritePtr, 128, 1'b1);
    reg_write(12'h04C, 1, 1'b1);
    reg_read(12'h04C, value, 1'b1);
    reg_read(12'hFFC, value, 1'b1);
    reg_write(12'h010, 1, 1'b1);
    // Period clamp
    reg_write(TbPeriod, 10);
    reg_expect(TbPeriod, MinPeriod, "TB_PERIOD below the minimum");
    reg_write(TbPeriod, 100000);
    reg_expect(TbPeriod, 100000, "TB_PERIOD");
    // Ring geometry checks
    reg_write(RingSize, 32'h1800, 1'b1);
    reg_write(RingSize, 0, 1'b1);
    reg_write(RingSize, 32'h3000);
    reg_expect(RingSize, 32'h3000, "RING_SIZE");
    reg_write(RingBaseLo, 32'h1234, 1'b1);
    reg_write(RingBaseLo, 32'hABCD_E000);
    reg_write(RingBaseHi, 32'h0000_0012);
    reg_expect(RingBaseLo, 32'hABCD_E000, "RING_BASE_LO");
    reg_expect(RingBaseHi, 32'h12, "RING_BASE_HI");
    reg_write(ReadPtr, 32'h40, 1'b1);
    reg_write(ReadPtr, 32'h3000, 1'b1);
    reg_write(ReadPtr, 32'h2F80, 1'b1);
    reg_write(ReadPtr, 32'h0);
    reg_expect(ReadPtr, 32'h0, "READ_PTR");
    reg_write(RingSize, 32'h2000);
    // Geometry is locked while the DMA is enabled
    reg_write(DmaCtrl, 1);
    reg_read(DmaStatus, value);
    check(value[1:0] == 2'd1, $sformatf("DMA_STATUS when enabled %h", value));
    reg_write(RingSize, 32'h1000, 1'b1);
    reg_write(RingBaseLo, 0, 1'b1);
    reg_write(RingBaseHi, 0, 1'b1);
    reg_write(ReadPtr, 32'h80, 1'b1);
    reg_write(DmaCtrl, 0);
    wait_ring_idle();
    reg_write(RingSize, 32'h1000);
    reg_write(Threshold, 32'h0000_0380);
    reg_expect(Threshold, 32'h380, "RING_THRESHOLD");
    reg_write(TbFirstLo, 32'h89AB_CDEF);
    reg_write(TbFirstHi, 32'h0123_4567);
    reg_expect(TbFirstLo, 32'h89AB_CDEF, "TB_FIRST_LO");
    reg_expect(TbFirstHi, 32'h0123_4567, "TB_FIRST_HI");
    reg_write(DumpDropCount, 5);
    reg_expect(DumpDropCount, 0, "DUMP_DROP_COUNT after a write");
  endtask

  // Dumps at the peak rate drop at the full dump record buffer, dumps with wider gaps drop at
  // the full ring; both counters stop at 0xFFFF while the events go on
  task automatic send_drops(int count, int gap);
    for (int d = 0; d < count; d++) begin
      send_dump(d % 64, 1'b0);
      repeat (gap) @(posedge clk);
    end
  endtask

  task automatic test_drop_saturate();
    logic [31:0] value;

    // dump record buffer
    setup_ring(40'h00_0060_0000, 16384, 0);
    reg_write(DmaCtrl, 1);
    u_mem.stall = 1'b1;
    for (int d = 0; d < 64; d++) send_dump(d);
    repeat (20) @(posedge clk);
    reg_read(DmaStatus, value);
    check(value[22:16] == 7'd64, $sformatf("dump buffer holds %0d records", value[22:16]));
    send_drops(65000, 0);
    repeat (20) @(posedge clk);
    reg_expect(DumpDropCount, 65000, "DUMP_DROP_COUNT below saturation");
    send_drops(535, 0);
    repeat (20) @(posedge clk);
    reg_expect(DumpDropCount, 32'hFFFF, "DUMP_DROP_COUNT at saturation");
    send_drops(300, 0);
    repeat (20) @(posedge clk);
    reg_expect(DumpDropCount, 32'hFFFF, "DUMP_DROP_COUNT held at saturation");
    check(events[IrqDumpRecordDrop] == 65835, $sformatf(
          "DUMP_RECORD_DROP events %0d, expected 65835", events[IrqDumpRecordDrop]));
    reg_write(DumpDropCount, 32'h1234);
    reg_expect(DumpDropCount, 0, "DUMP_DROP_COUNT after clearing");
    send_drops(3, 0);
    repeat (20) @(posedge clk);
    reg_expect(DumpDropCount, 3, "DUMP_DROP_COUNT counting again");
    reg_expect(RingDropCount, 0, "RING_DROP_COUNT while the bus stalls");
    u_mem.stall = 1'b0;
    host_active = 1'b1;
    wait_delivered();
    check(delivered == 64, $sformatf("%0d dump records delivered", delivered));
    host_active = 1'b0;
    wait_quiet(200);

    // ring of 32 slots with 31 records unread
    reg_write(DmaCtrl, 0);
    wait_ring_idle();
    setup_ring(40'h00_0070_0000, 4096, 0);
    reg_write(DmaCtrl, 1);
    reg_write(DumpDropCount, 0);
    for (int d = 0; d < 31; d++) begin
      send_dump(d);
      repeat (8) @(posedge clk);
    end
    wait_quiet(1000);
    reg_expect(WritePtr, 31 * 128, "WRITE_PTR of a full ring");
    send_drops(65000, 8);
    wait_quiet(500);
    reg_expect(RingDropCount, 65000, "RING_DROP_COUNT below saturation");
    send_drops(535, 8);
    wait_quiet(500);
    reg_expect(RingDropCount, 32'hFFFF, "RING_DROP_COUNT at saturation");
    send_drops(300, 8);
    wait_quiet(500);
    reg_expect(RingDropCount, 32'hFFFF, "RING_DROP_COUNT held at saturation");
    reg_expect(DumpDropCount, 0, "DUMP_DROP_COUNT while the ring is full");
    reg_expect(WritePtr, 31 * 128, "WRITE_PTR after the drops");
    check(events[IrqRingOverrun] == 65835, $sformatf(
          "RING_OVERRUN events %0d, expected 65835", events[IrqRingOverrun]));
    reg_write(RingDropCount, 32'hFFFF);
    reg_expect(RingDropCount, 0, "RING_DROP_COUNT after clearing");
    send_drops(2, 8);
    wait_quiet(500);
    reg_expect(RingDropCount, 2, "RING_DROP_COUNT counting again");
    host_poll();
    check(delivered == 64 + 31, $sformatf("%0d records delivered", delivered));
    check(dump_expect.size() == 0, "dump records of the full ring missing");
    expect_events(0, 0, 0, 65837, 0, 65838);
  endtask

  // Records in the slots from `from` up to `upto`, read without moving READ_PTR
  task automatic read_records(int unsigned from, int unsigned upto);
    for (int unsigned p = from; p != upto; p = (p + 128) % ring_size) check_record(ring_base + 40'(p));
  endtask

  task automatic read_ptr_refused(logic [31:0] value, int unsigned read_ptr, int unsigned write_ptr);
    reg_write(ReadPtr, value, 1'b1);
    reg_expect(ReadPtr, read_ptr, $sformatf("READ_PTR after a refused write of %h", value));
    reg_expect(WritePtr, write_ptr, $sformatf("WRITE_PTR after a refused write of %h", value));
  endtask

  // READ_PTR writes while the unread records wrap past the end of the ring
  task automatic test_read_ptr_wrapped();
    logic [31:0] refused[] = '{
        32'h280, 32'h800, 32'hB80, 32'hC40, 32'h040, 32'h1000, 32'h1080, 32'h1C00, 32'hFFFF_FC00
    };
    setup_ring(40'h00_0080_0000, 4096, 0);
    reg_write(DmaCtrl, 1);
    for (int d = 0; d < 24; d++) begin
      send_dump(d);
      repeat (8) @(posedge clk);
    end
    wait_quiet(1000);
    host_poll();
    reg_expect(ReadPtr, 32'hC00, "READ_PTR after the first records");
    for (int d = 0; d < 12; d++) begin
      send_dump(d);
      repeat (8) @(posedge clk);
    end
    wait_quiet(1000);
    reg_expect(WritePtr, 32'h200, "WRITE_PTR after the wrap");

    // outside the range from 0xC00 round to 0x200, unaligned, or not below RING_SIZE
    foreach (refused[k]) read_ptr_refused(refused[k], 32'hC00, 32'h200);

    // the ring still counts from 0xC00: 19 more records fill it, the next two are dropped
    for (int d = 0; d < 21; d++) begin
      send_dump(d, d < 19);
      repeat (8) @(posedge clk);
    end
    wait_quiet(1000);
    reg_expect(WritePtr, 32'hB80, "WRITE_PTR of the full ring");
    reg_expect(RingDropCount, 2, "RING_DROP_COUNT of the full ring");

    // forward across the wrap, then up to WRITE_PTR
    read_records(32'hC00, 32'h000);
    reg_write(ReadPtr, 32'h000);
    reg_expect(ReadPtr, 32'h000, "READ_PTR moved across the wrap");
    read_ptr_refused(32'hC00, 32'h000, 32'hB80);
    read_records(32'h000, 32'hB80);
    reg_write(ReadPtr, 32'hB80);
    reg_expect(ReadPtr, 32'hB80, "READ_PTR moved to WRITE_PTR");
    host_rp = 32'hB80;
    check(delivered == 24 + 31, $sformatf("%0d records delivered", delivered));
    send_dump(5);
    wait_quiet(1000);
    host_poll();
    check(dump_expect.size() == 0, "dump records missing");
    reg_expect(RingDropCount, 2, "RING_DROP_COUNT at the end");
    expect_events(0, 0, 0, 2, 0, 0);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "meas_records";
    reset_pulse_init();
    case (test_name)
      "meas_records": test_meas_records();
      "ring_wrap": test_ring_wrap();
      "ring_full": test_ring_full();
      "dump_burst": test_dump_burst();
      "write_error": test_write_error();
      "dma_toggle": test_dma_toggle();
      "reset_mid": test_reset_mid();
      "irq_events": test_irq_events();
      "registers": test_registers();
      "timebase": test_timebase();
      "aligned": test_aligned();
      "drop_saturate": test_drop_saturate();
      "read_ptr_wrapped": test_read_ptr_wrapped();
      default: begin
        errors++;
        $error("unknown test %s", test_name);
      end
    endcase
    repeat (10) @(posedge clk);
    checks += u_mem.checks;
    errors += u_mem.errors;
    $display("test %s: %0d checks, %0d errors, %0d records delivered, %0d cycles", test_name,
             checks, errors, delivered, cycle);
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
