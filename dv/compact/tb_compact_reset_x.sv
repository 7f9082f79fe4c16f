// Compact build from an unknown start: the control outputs must be known and
// quiet in reset, stay known once it is released, and answer one read
module tb_compact_reset_x;
  import lgn_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned IdleCycles = 2000;

  logic clk;
  logic rst_n;
  logic [RegAddrW-1:0] paddr;
  logic psel, penable;
  logic pready, pslverr, irq;
  logic [RegDataW-1:0] prdata;

  lgn_gnss_compact_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sample_strobe_i(1'b0),
      .l1_i_i         ('0),
      .l1_q_i         ('0),
      .s_apb_paddr_i  (paddr),
      .s_apb_psel_i   (psel),
      .s_apb_penable_i(penable),
      .s_apb_pwrite_i (1'b0),
      .s_apb_pwdata_i ('0),
      .s_apb_pstrb_i  ('0),
      .s_apb_pprot_i  ('0),
      .s_apb_pready_o (pready),
      .s_apb_prdata_o (prdata),
      .s_apb_pslverr_o(pslverr),
      .irq_o          (irq)
  );

  longint cycle;
  lgn_dv_clock #(.DefaultWatchdog(20_000)) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  int unsigned checks;
  int unsigned errors;

  task automatic check_outputs(input bit in_reset);
    checks++;
    if ($isunknown({pready, pslverr, irq})) begin
      errors++;
      $error("cycle %0d: pready %b pslverr %b irq_o %b", cycle, pready, pslverr, irq);
    end else if (in_reset && (pready || irq)) begin
      errors++;
      $error("cycle %0d: pready or irq_o high in reset", cycle);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;

    // In reset, after the first edges
    for (int unsigned k = 0; k < ResetCycles; k++) begin
      @(negedge clk);
      if (k >= 2) check_outputs(1'b1);
    end

    // Released and idle
    rst_n = 1'b1;
    repeat (IdleCycles) begin
      @(negedge clk);
      check_outputs(1'b0);
    end

    // One read of the first register
    psel = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(negedge clk);
      check_outputs(1'b0);
    end while (pready !== 1'b1 && errors == 0 && cycle < 19_000);
    checks++;
    if (pready !== 1'b1 || $isunknown(prdata)) begin
      errors++;
      $error("read of address 0: pready %b prdata %h", pready, prdata);
    end
    psel = 1'b0;
    penable = 1'b0;

    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end
endmodule
