// Compact build smoke test: APB access and its errors, an access in the first cycle
// after reset and a reset in mid-access, and records through the FIFO under a slow
// reader until it overruns
module tb_compact;
  timeunit 1ns; timeprecision 1ps;
  import lgn_pkg::*;
  import lgn_dv_pkg::*;

  localparam logic [RegAddrW-1:0] MeasBase = RegionMeasDma;
  localparam logic [RegAddrW-1:0] FifoCtrl = MeasBase + 20'h080;
  localparam logic [RegAddrW-1:0] FifoStatus = MeasBase + 20'h084;
  localparam logic [RegAddrW-1:0] FifoData = MeasBase + 20'h088;
  localparam logic [RegAddrW-1:0] FifoDropCount = MeasBase + 20'h08C;
  localparam int unsigned FifoRecords = 64;
  localparam int unsigned CodeChips = 64;
  localparam longint MeasPeriod = 48000;
  localparam longint MeasFirst = 20000;

  // The benches of one top share a Verilator model, in which +BENCH names the
  // one that runs. The others keep their clock stopped and start no test.
  function automatic bit bench_selected();
    string name;
    return !$value$plusargs("BENCH=%s", name) || name == "tb_compact";
  endfunction
  bit selected = bench_selected();

  logic clk = 0;
  logic rst_n = 0;
  initial if (selected) forever #1 clk = !clk;

  logic strobe = 0;
  logic [3:0] l1_i = '0, l1_q = '0;
  logic [RegAddrW-1:0] paddr = '0;
  logic psel = 0, penable = 0, pwrite = 0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '1;
  logic pready, pslverr, irq;
  logic [31:0] prdata;

  lgn_gnss_compact_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sample_strobe_i(strobe),
      .l1_i_i         (l1_i),
      .l1_q_i         (l1_q),
      .s_apb_paddr_i  (paddr),
      .s_apb_psel_i   (psel),
      .s_apb_penable_i(penable),
      .s_apb_pwrite_i (pwrite),
      .s_apb_pwdata_i (pwdata),
      .s_apb_pstrb_i  (pstrb),
      .s_apb_pprot_i  (3'b000),
      .s_apb_pready_o (pready),
      .s_apb_prdata_o (prdata),
      .s_apb_pslverr_o(pslverr),
      .irq_o          (irq)
  );

  lgn_checker results = new();
  lgn_rng rng = new(64'hC0C0_0001);
  longint unsigned cycle = 0;
  always @(posedge clk) cycle++;

  // Noise-only front end, one sample every eighth cycle
  always @(posedge clk) begin
    if (cycle % 8 == 0) begin
      strobe <= 1'b1;
      l1_i   <= 4'(lgn_band_front_end::quantize(2.0 * rng.gauss()));
      l1_q   <= 4'(lgn_band_front_end::quantize(2.0 * rng.gauss()));
    end else begin
      strobe <= 1'b0;
    end
  end

  // APB master, with a random gap between transfers
  task automatic apb(logic write, logic [RegAddrW-1:0] addr, logic [31:0] data, logic [3:0] strb,
                     output logic [31:0] rdata, output logic error);
    int waits;
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    @(negedge clk);
    penable = 1;
    waits   = 0;
    while (!pready) begin
      @(negedge clk);
      waits++;
      results.check(waits < RegAnswerCycles + 4, $sformatf("no pready for 0x%05h", addr));
      if (waits >= RegAnswerCycles + 4) break;
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #0.1;
    psel = 0;
    penable = 0;
    repeat ($urandom_range(0, 2)) @(negedge clk);
  endtask

  task automatic write_expect(logic [RegAddrW-1:0] addr, logic [31:0] data, bit expect_error,
                              logic [3:0] strb = '1);
    logic [31:0] rdata;
    logic error;
    apb(1, addr, data, strb, rdata, error);
    results.check(error == expect_error, $sformatf(
                  "write 0x%05h strb %b: pslverr %0b, expected %0b", addr, strb, error, expect_error
                  ));
    results.check(rdata == 0, $sformatf("write 0x%05h returned prdata 0x%08h", addr, rdata));
  endtask

  task automatic read_expect(logic [RegAddrW-1:0] addr, logic [31:0] expected, bit expect_error = 0,
                             logic [31:0] mask = '1);
    logic [31:0] rdata;
    logic error;
    apb(0, addr, '0, '1, rdata, error);
    results.check(error == expect_error, $sformatf(
                  "read 0x%05h: pslverr %0b, expected %0b", addr, error, expect_error));
    results.check((rdata & mask) == (expected & mask), $sformatf(
                  "read 0x%05h: 0x%08h, expected 0x%08h", addr, rdata, expected));
  endtask

  task automatic read_value(logic [RegAddrW-1:0] addr, output logic [31:0] value);
    logic error;
    apb(0, addr, '0, '1, value, error);
    results.check(!error, $sformatf("read 0x%05h answered pslverr", addr));
  endtask

  task automatic release_reset();
    // The master starts an access while the block is still in reset
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = RegionGlobal;
    @(negedge clk);
    penable = 1;
    repeat (3) begin
      results.check(!pready, "pready high in reset");
      @(negedge clk);
    end
    rst_n = 1;
    while (!pready) @(negedge clk);
    results.check(!pslverr && prdata == 32'h4C47_4E53, $sformatf(
                  "access taken in the first cycle after reset read 0x%08h", prdata));
    @(posedge clk);
    #0.1;
    psel = 0;
    penable = 0;
  endtask

  // Register map of the compact build
  task automatic test_regs();
    read_expect(RegionGlobal + 20'h000, 32'h4C47_4E53);
    read_expect(RegionGlobal + 20'h008, 32'h0008_0118);
    write_expect(RegionGlobal + 20'h000, 32'h1, 1);
    write_expect(RegionGlobal + 20'h014, 32'h0003_FFFF, 0);
    read_expect(RegionGlobal + 20'h014, 32'h0003_FFFF);
    write_expect(RegionGlobal + 20'h014, 32'h0, 1, 4'b0111);
    read_expect(RegionGlobal + 20'h014, 32'h0003_FFFF);
    write_expect(RegionGlobal + 20'h014, 32'h0, 0);
    read_expect(RegionInputCond + 20'h008, 32'h10);
    read_expect(RegionInputCond + 20'h800, 32'h0, 1);
    read_expect(RegionInputCond + 20'h100, 32'h0, 1);
    write_expect(RegionInputCond + 20'h100, 32'h1, 1);
    read_expect(MeasBase + 20'h004, 32'd48000);
    read_expect(MeasBase + 20'h020, 32'h0, 1);
    write_expect(MeasBase + 20'h030, 32'h1000, 1);
    read_expect(MeasBase + 20'h040, 32'h0, 1);
    read_expect(MeasBase + 20'h044, 32'h0);
    read_expect(FifoStatus, 32'h0);
    read_expect(FifoData, 32'h0, 1);
    write_expect(FifoData, 32'h0, 1);
    read_expect(MeasBase + 20'h090, 32'h0, 1);
    read_expect(RegionChannel + 20'(23 * 'h100) + 20'h04, 32'h0, 0, 32'h0);
    read_expect(RegionChannel + 20'(24 * 'h100) + 20'h04, 32'h0, 1);
    read_expect(RegionAid, 32'h0, 1);
    read_expect(20'hFFFFC, 32'h0, 1);

    // A master that gives up a slow access (a channel register) gets nothing from it,
    // and its next access gets its own answer. The slave's check of the master's
    // protocol is off for this part only.
    $assertoff(0, u_dut.u_core.g_apb.u_regs_apb);
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = RegionChannel + 20'h04;
    @(negedge clk);
    penable = 1;
    @(negedge clk);
    psel = 0;
    penable = 0;
    repeat (6) begin
      @(negedge clk);
      results.check(!pready, "pready for an access the master gave up");
    end
    $asserton(0, u_dut.u_core.g_apb.u_regs_apb);
    read_expect(RegionGlobal + 20'h000, 32'h4C47_4E53);

    // Reset during an access: no pready for it, and a new access works after reset
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = RegionGlobal + 20'h014;
    pwdata = 32'h5;
    @(negedge clk);
    penable = 1;
    rst_n   = 0;
    repeat (4) begin
      @(negedge clk);
      results.check(!pready, "pready high in reset");
    end
    psel = 0;
    penable = 0;
    rst_n = 1;
    read_expect(RegionGlobal + 20'h014, 32'h0);
    read_expect(RegionGlobal + 20'h008, 32'h0008_0118);
  endtask

  // A channel on a 64-chip code with dump records, so that a record comes every 3,003 samples
  task automatic start_channel();
    lgn_signal signal;
    lgn_chan_setup setup;
    lgn_reg_write_t writes[$];
    signal = lgn_scenario::make_signal("ca1", 0, lgn_ca_codes::make(1, CodeChips), null, 0.0, 0.0,
                                       0.0, 1.0);
    setup = lgn_scenario::follow(signal, 0, 4000, 0, 0, 0);
    lgn_scenario::set_comp(setup.comp[0], signal.data, 0, 0);
    setup.record_en = 1;
    setup.compute_start_states();
    setup.config_writes(writes);
    setup.start_writes(writes);
    foreach (writes[k]) write_expect(writes[k].addr, writes[k].data, 0);
    write_expect(setup.base() + 20'h88, 32'h1, 0);
  endtask

  // One record through FIFO_DATA, checked against the record layout
  longint last_dump_index = -1;
  longint next_meas_index = MeasFirst;
  int unsigned dumps_read = 0, meas_read = 0;

  task automatic read_record();
    logic [31:0] words[32];
    logic [31:0] status;
    longint index;
    foreach (words[w]) begin
      read_value(FifoStatus, status);
      results.check(status[12:8] == 5'(w), $sformatf(
                    "FIFO_STATUS.WORD %0d before word %0d", status[12:8], w));
      read_value(FifoData, words[w]);
    end
    index = {words[3], words[2]};
    results.check(words[0][13:8] == 0, $sformatf("record of channel %0d", words[0][13:8]));
    if (words[0][7:0] == 8'h02) begin
      if (last_dump_index >= 0) begin
        results.check(index - last_dump_index >= 3002 && index - last_dump_index <= 3003, $sformatf(
                      "dump at %0d after one at %0d", index, last_dump_index));
      end
      last_dump_index = index;
      dumps_read++;
    end else if (words[0][7:0] == 8'h01) begin
      results.check(index == next_meas_index, $sformatf(
                    "measurement at %0d, expected %0d", index, next_meas_index));
      next_meas_index = index + MeasPeriod;
      meas_read++;
    end else begin
      results.fail($sformatf("record kind 0x%02h", words[0][7:0]));
    end
  endtask

  task automatic test_fifo();
    logic [31:0] status, value;
    write_expect(MeasBase + 20'h008, 32'(MeasFirst), 0);
    write_expect(MeasBase + 20'h000, 32'h1, 0);
    write_expect(FifoCtrl, 32'h1, 0);
    write_expect(RegionGlobal + 20'h014, 32'h0002_0000, 0);
    start_channel();

    // Slow reader: one record every 40,000 cycles, while records come every 24,000
    for (int k = 0; k < 12; k++) begin
      repeat (40000) @(negedge clk);
      do read_value(FifoStatus, status); while (status[6:0] == 0);
      read_record();
    end

    // No reader until the FIFO overruns
    do begin
      repeat (24000) @(negedge clk);
      read_value(FifoStatus, status);
    end while (!status[16]);
    results.check(status[6:0] == 7'(FifoRecords), $sformatf(
                  "%0d records held at overrun", status[6:0]));
    read_value(FifoDropCount, value);
    results.check(value >= 1, "no drop counted at overrun");
    read_value(RegionGlobal + 20'h010, value);
    results.check(value[17] && irq, "RECORD_FIFO interrupt not raised");
    write_expect(FifoStatus, 32'h0001_0000, 0);
    write_expect(FifoCtrl, 32'h0, 0);
    repeat (100) @(negedge clk);

    // Drain: every record held is read back whole and in order
    read_value(FifoStatus, status);
    results.check(!status[16], "OVERRUN not cleared");
    for (int k = 0; k < int'(status[6:0]); k++) read_record();
    read_expect(FifoStatus, 32'h0, 0, 32'h0000_1F7F);
    read_expect(FifoData, 32'h0, 1);
    results.check(dumps_read > 60 && meas_read >= 1, $sformatf(
                  "%0d dump and %0d measurement records", dumps_read, meas_read));
    $display("records read: %0d dump, %0d measurement", dumps_read, meas_read);
  endtask

  string test_name;

  initial begin
    wait (selected);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs";
    release_reset();
    case (test_name)
      "regs":  test_regs();
      "fifo":  test_fifo();
      default: results.fail($sformatf("unknown test %s", test_name));
    endcase
    results.report();
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (4_000_000) @(posedge clk);
    results.fail("watchdog");
    results.report();
    $fatal(1, "watchdog");
  end

endmodule
