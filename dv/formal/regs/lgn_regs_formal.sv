// Formal harness of the register slaves and their sequencer, with free units
module lgn_regs_formal
  import lgn_pkg::*;
  import lgn_host_pkg::*;
#(
    parameter bit Apb = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [  RegAddrW-1:0] addr_i,
    input logic [  RegAddrW-1:0] read_addr_i,
    input logic [  RegDataW-1:0] wdata_i,
    input logic [RegDataW/8-1:0] strb_i,
    input logic                  aw_valid_i,
    input logic                  w_valid_i,
    input logic                  ar_valid_i,
    input logic                  b_ready_i,
    input logic                  r_ready_i,
    input logic                  write_i,

    input reg_rsp_t      [ NumRegPorts-1:0]                unit_rsp_i,
    input logic          [      NumIrq-1:0]                irq_event_i,
    input logic          [ NumCounters-1:0][CountIncW-1:0] count_inc_i,
    input sample_index_t                                   sample_index_i
);

  reg_req_t [NumRegPorts-1:0] unit_req;
  logic irq;
  logic [MaxBands-1:0][CarrFreqW-1:0] band_if;
  logic start, busy, done;

  if (Apb) begin : g_apb
    logic pready, pslverr;
    logic [RegDataW-1:0] prdata;

    lgn_regs_apb u_dut (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .s_apb_paddr_i  (addr_i),
        .s_apb_psel_i   (aw_valid_i),
        .s_apb_penable_i(w_valid_i),
        .s_apb_pwrite_i (write_i),
        .s_apb_pwdata_i (wdata_i),
        .s_apb_pstrb_i  (strb_i),
        .s_apb_pprot_i  ('0),
        .s_apb_pready_o (pready),
        .s_apb_prdata_o (prdata),
        .s_apb_pslverr_o(pslverr),
        .unit_req_o     (unit_req),
        .unit_rsp_i     (unit_rsp_i),
        .irq_event_i    (irq_event_i),
        .count_inc_i    (count_inc_i),
        .irq_o          (irq),
        .sample_index_i (sample_index_i),
        .band_if_o      (band_if)
    );

    assign {start, busy, done} = {u_dut.u_global.start_i, u_dut.u_global.busy_o, u_dut.u_global.done_o};
  end else begin : g_axil
    logic aw_ready, w_ready, ar_ready, b_valid, r_valid;
    logic [1:0] b_resp, r_resp;
    logic [RegDataW-1:0] r_data;

    lgn_regs_axil u_dut (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .s_axil_awaddr_i (addr_i),
        .s_axil_awprot_i ('0),
        .s_axil_awvalid_i(aw_valid_i),
        .s_axil_awready_o(aw_ready),
        .s_axil_wdata_i  (wdata_i),
        .s_axil_wstrb_i  (strb_i),
        .s_axil_wvalid_i (w_valid_i),
        .s_axil_wready_o (w_ready),
        .s_axil_bresp_o  (b_resp),
        .s_axil_bvalid_o (b_valid),
        .s_axil_bready_i (b_ready_i),
        .s_axil_araddr_i (read_addr_i),
        .s_axil_arprot_i ('0),
        .s_axil_arvalid_i(ar_valid_i),
        .s_axil_arready_o(ar_ready),
        .s_axil_rdata_o  (r_data),
        .s_axil_rresp_o  (r_resp),
        .s_axil_rvalid_o (r_valid),
        .s_axil_rready_i (r_ready_i),
        .unit_req_o      (unit_req),
        .unit_rsp_i      (unit_rsp_i),
        .irq_event_i     (irq_event_i),
        .count_inc_i     (count_inc_i),
        .irq_o           (irq),
        .sample_index_i  (sample_index_i),
        .band_if_o       (band_if)
    );

    assign {start, busy, done} = {u_dut.u_global.start_i, u_dut.u_global.busy_o, u_dut.u_global.done_o};
  end

  lgn_regs_global_props u_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (start),
      .busy_o    (busy),
      .done_o    (done),
      .unit_req_o(unit_req),
      .unit_rsp_i(unit_rsp_i)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

endmodule
