// Integration testbench of the host paths through lgn_gnss_top
`timescale 1ns / 1ps

module tb_top_host;

  import lgn_pkg::*;

  localparam int unsigned WatchdogCycles = 200_000;
  localparam logic [31:0] ExpBuild = 32'h000F_0240;

  logic clk = 1'b0;
  logic rst_n;
  logic strobe;
  logic [3:0] l1_i, l1_q, l5_i, l5_q;

  logic [19:0] awaddr, araddr;
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;

  logic [ 3:0] m_awid;
  logic [39:0] m_awaddr;
  logic [ 7:0] m_awlen;
  logic [ 2:0] m_awsize;
  logic [ 1:0] m_awburst;
  logic [ 3:0] m_awcache;
  logic [ 2:0] m_awprot;
  logic m_awvalid, m_wlast, m_wvalid, m_bready;
  logic [63:0] m_wdata;
  logic [7:0] m_wstrb;
  logic aid_tready;
  logic irq;

  always #1.3 clk = !clk;

  lgn_gnss_top dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .sample_strobe_i    (strobe),
      .l1_i_i             (l1_i),
      .l1_q_i             (l1_q),
      .l5_i_i             (l5_i),
      .l5_q_i             (l5_q),
      .s_axil_awaddr_i    (awaddr),
      .s_axil_awprot_i    (3'b000),
      .s_axil_awvalid_i   (awvalid),
      .s_axil_awready_o   (awready),
      .s_axil_wdata_i     (wdata),
      .s_axil_wstrb_i     (wstrb),
      .s_axil_wvalid_i    (wvalid),
      .s_axil_wready_o    (wready),
      .s_axil_bresp_o     (bresp),
      .s_axil_bvalid_o    (bvalid),
      .s_axil_bready_i    (bready),
      .s_axil_araddr_i    (araddr),
      .s_axil_arprot_i    (3'b000),
      .s_axil_arvalid_i   (arvalid),
      .s_axil_arready_o   (arready),
      .s_axil_rdata_o     (rdata),
      .s_axil_rresp_o     (rresp),
      .s_axil_rvalid_o    (rvalid),
      .s_axil_rready_i    (rready),
      .m_axi_awid_o       (m_awid),
      .m_axi_awaddr_o     (m_awaddr),
      .m_axi_awlen_o      (m_awlen),
      .m_axi_awsize_o     (m_awsize),
      .m_axi_awburst_o    (m_awburst),
      .m_axi_awcache_o    (m_awcache),
      .m_axi_awprot_o     (m_awprot),
      .m_axi_awvalid_o    (m_awvalid),
      .m_axi_awready_i    (1'b1),
      .m_axi_wdata_o      (m_wdata),
      .m_axi_wstrb_o      (m_wstrb),
      .m_axi_wlast_o      (m_wlast),
      .m_axi_wvalid_o     (m_wvalid),
      .m_axi_wready_i     (1'b1),
      .m_axi_bid_i        ('0),
      .m_axi_bresp_i      (2'b00),
      .m_axi_bvalid_i     (1'b0),
      .m_axi_bready_o     (m_bready),
      .s_axis_aid_tdata_i ('0),
      .s_axis_aid_tvalid_i(1'b0),
      .s_axis_aid_tready_o(aid_tready),
      .s_axis_aid_tlast_i (1'b0),
      .irq_o              (irq)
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

  // Front end: a strobe every eighth cycle, with an optional early strobe
  int strobe_count = 0;
  bit early_strobe = 1'b0;
  always @(posedge clk) begin
    strobe_count <= (strobe_count == 7 || (early_strobe && strobe_count == 4)) ? 0 :
        strobe_count + 1;
    if (early_strobe && strobe_count == 4) early_strobe <= 1'b0;
    strobe <= (strobe_count == 7 || (early_strobe && strobe_count == 4));
    l1_i   <= 4'($urandom_range(0, 15));
    l1_q   <= 4'($urandom_range(0, 15));
    l5_i   <= 4'($urandom_range(0, 15));
    l5_q   <= 4'($urandom_range(0, 15));
  end

  // Commands seen on the core broadcast
  chan_cmd_t cmds[$];
  always @(posedge clk) begin
    if (dut.u_core.cmd_valid) cmds.push_back(dut.u_core.cmd);
  end

  // Nothing accepted while any reset is active
  always @(posedge clk) begin
    if (!dut.u_core.rst_n) begin
      check({awready, wready, arready, bvalid, rvalid, irq, aid_tready, m_awvalid, m_wvalid} == '0,
            "port active in reset");
    end
  end

  // AXI4-Lite master
  task automatic axi_write(logic [19:0] addr, logic [31:0] data, output logic [1:0] resp);
    fork
      begin
        repeat ($urandom_range(0, 3)) @(posedge clk);
        awvalid <= 1'b1;
        awaddr  <= addr;
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        repeat ($urandom_range(0, 3)) @(posedge clk);
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= 4'hF;
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axi_read(logic [19:0] addr, output logic [31:0] data, output logic [1:0] resp);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    repeat ($urandom_range(0, 3)) @(posedge clk);
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic write_ok(logic [19:0] addr, logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, resp);
    check(resp == 2'b00, $sformatf("write %05h answered %0d", addr, resp));
  endtask

  task automatic write_err(logic [19:0] addr, logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, resp);
    check(resp == 2'b10, $sformatf("write %05h answered %0d, expected SLVERR", addr, resp));
  endtask

  task automatic read_check(logic [19:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp == 2'b00 && (data & mask) == (expected & mask), $sformatf(
          "read %05h gave %08h resp %0d, expected %08h", addr, data, resp, expected));
  endtask

  task automatic read_err(logic [19:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp == 2'b10 && data == 0, $sformatf(
          "read %05h answered %0d, expected SLVERR", addr, resp));
  endtask

  task automatic read_value(logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    check(resp == 2'b00, $sformatf("read %05h answered %0d", addr, resp));
  endtask

  function automatic logic [19:0] ch(int c, logic [7:0] offset);
    return 20'h10000 + 20'(c * 256) + 20'(offset);
  endfunction

  task automatic wait_state(int c, logic [1:0] state, logic [3:0] gen);
    logic [31:0] status;
    int tries = 0;
    do begin
      read_value(ch(c, 8'hA0), status);
      tries++;
    end while (status[1:0] != state && tries < 400);
    check(status[1:0] == state && status[7:4] == gen, $sformatf(
          "channel %0d status %08h, expected state %0d gen %0d", c, status, state, gen));
  endtask

  task automatic test_map();
    logic [31:0] value;
    read_check(20'h00000, 32'h4C47_4E53);
    read_check(20'h00004, 32'h0001_0000);
    read_check(20'h00008, ExpBuild);
    write_err(20'h00000, 32'h0);
    read_check(20'h03010, 32'd5);
    write_err(20'h03014, 32'h1);
    read_err(20'h03FFC);
    // Aiding region: the FIFO is empty and every other word refused
    read_check(20'h07000, 32'd0);
    write_err(20'h07000, 32'h1);
    read_err(20'h07010);
    read_err(20'h14000);
    read_err(20'h80000);
    // Code RAM window
    for (int i = 0; i < 8; i++) write_ok(20'h40000 + 20'(i * 2044), 32'hC0DE_0000 + i);
    for (int i = 0; i < 8; i++) read_check(20'h40000 + 20'(i * 2044), 32'hC0DE_0000 + i);
    // Input conditioning of both bands
    read_check(20'h01008, 32'd16);
    read_check(20'h01808, 32'd16);
    write_ok(20'h01808, 32'd24);
    read_check(20'h01808, 32'd24);
    read_check(20'h01008, 32'd16);
    // Tracking global block
    write_ok(20'h04004, 32'h0012_3456);
    read_check(20'h04004, 32'h0012_3456);
    // Band IF words reach the banks
    write_ok(20'h00030, 32'h1234_5678);
    write_ok(20'h00034, 32'h0000_9ABC);
    read_check(20'h00034, 32'h0000_9ABC);
    check(dut.u_core.band_if[0] == 48'h9ABC_1234_5678, "IF_L1 at the banks");
    write_ok(20'h00034, 32'h0);
    write_ok(20'h00030, 32'h0);
  endtask

  task automatic test_channel();
    logic [31:0] low, high, status;
    int c = 13;
    longint unsigned start;
    // GPS C/A-like data component from the LFSR pair
    write_ok(ch(c, 8'h00), 32'h0008_0400);
    write_ok(ch(c, 8'h04), 32'd1023);
    write_ok(ch(c, 8'h08), 32'd697235);
    write_ok(ch(c, 8'h20), 32'h0A0A_0001);
    write_ok(ch(c, 8'h24), 32'h03A6_0204);
    write_ok(ch(c, 8'h28), 32'h0155_03FF);
    write_ok(ch(c, 8'h38), 32'h0155_03FF);
    read_value(20'h00020, low);
    read_value(20'h00024, high);
    start = {high, low} + 300;
    write_ok(ch(c, 8'h60), start[31:0]);
    write_ok(ch(c, 8'h64), start[63:32]);
    write_ok(ch(c, 8'h74), 32'h7A96_2F5D);
    write_ok(ch(c, 8'h78), 32'h0000_0574);
    write_ok(ch(c, 8'h7C), 32'd0);
    cmds.delete();
    write_ok(ch(c, 8'h88), 32'h1);
    check(
        cmds.size() == 1 && cmds[0].op == CmdStart && cmds[0].chan == 6'(c) &&
              cmds[0].gen == 4'd1 && cmds[0].start_index == start,
        $sformatf("start command %p", cmds.size() ? cmds[0] : '0));
    // Configuration is refused while armed or running
    write_err(ch(c, 8'h04), 32'd511);
    read_check(ch(c, 8'h04), 32'd1023);
    wait_state(c, 2'd1, 4'd1);
    wait_state(c, 2'd2, 4'd1);
    write_err(ch(c, 8'h00), 32'h0);
    read_value(ch(c, 8'hA4), status);
    check(status[29:16] < 1023, $sformatf("CODE_POS chip %0d", status[29:16]));
    cmds.delete();
    write_ok(ch(c, 8'h88), 32'h2);
    check(cmds.size() == 1 && cmds[0].op == CmdStop && cmds[0].gen == 4'd2, "stop command");
    wait_state(c, 2'd0, 4'd2);
    write_ok(ch(c, 8'h04), 32'd511);
    read_check(ch(c, 8'h04), 32'd511);
  endtask

  task automatic test_irq();
    logic [31:0] value;
    write_ok(20'h00014, 32'h0000_0001);
    read_check(20'h00010, 32'h0);
    read_check(20'h00040, 32'h0);
    check(irq == 1'b0, "irq low before the timing error");
    @(posedge clk);
    early_strobe <= 1'b1;
    repeat (40) @(posedge clk);
    check(irq == 1'b1, "irq after an early strobe");
    read_check(20'h00010, 32'h1, 32'h1);
    read_check(20'h00040, 32'h1);
    write_ok(20'h00010, 32'h1);
    read_check(20'h00010, 32'h0, 32'h1);
    repeat (3) @(posedge clk);
    check(irq == 1'b0, "irq low after clear");
  endtask

  task automatic test_reset();
    logic [31:0] value;
    logic [ 1:0] resp;
    write_ok(20'h00014, 32'h0000_7FFF);
    write_ok(ch(3, 8'h04), 32'd77);
    fork
      begin
        repeat (2) @(posedge clk);
        rst_n <= 1'b0;
      end
      begin
        arvalid <= 1'b1;
        araddr  <= 20'h40000;
        repeat (6) @(posedge clk);
      end
    join
    arvalid <= 1'b0;
    rready  <= 1'b0;
    bready  <= 1'b0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    repeat (5) @(posedge clk);
    // Access from the first cycle after the external reset rises
    rst_n   <= 1'b1;
    arvalid <= 1'b1;
    araddr  <= 20'h00000;
    do @(posedge clk); while (!arready);
    check(dut.u_core.rst_n === 1'b1, "internal reset released before the first accept");
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    check(rdata == 32'h4C47_4E53 && rresp == 2'b00, $sformatf("first read after reset %08h", rdata
          ));
    rready <= 1'b0;
    read_check(20'h00014, 32'h0);
    read_check(ch(3, 8'h04), 32'h0);
    read_check(ch(13, 8'hA0), 32'h0);
    read_check(20'h00010, 32'h0);
  endtask

  // Coefficient table after reset: slope words keep [15:0], level words their 24 bits
  task automatic test_gain_coef();
    logic [19:0] addr;
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_write(20'h05114, 32'hFFFF_FFFF, resp);
    check(resp == 2'b00, $sformatf("write 05114 answered %0d", resp));
    read_check(20'h05114, 32'h0000_FFFF);
    for (int r = 0; r < 12; r++)
      for (int w = 0; w < 8; w++) begin
        addr = 20'h05100 + 20'(32 * r + 4 * w);
        write_ok(addr, 32'hFFFF_FFFF);
        axi_read(addr, data, resp);
        check(resp == 2'b00 && data == ((w % 2 == 1) ? 32'h0000_FFFF : 32'h00FF_FFFF),
              $sformatf("GAIN_COEF row %0d word %0d reads %08h after FFFFFFFF", r, w, data));
      end
  endtask

  initial begin
    string name;
    rst_n   = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "all";
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    if (name == "gain_coef") begin
      test_gain_coef();
    end else begin
      test_map();
      test_channel();
      test_irq();
      test_reset();
    end
    repeat (20) @(posedge clk);
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
