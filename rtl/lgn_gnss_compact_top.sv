// Compact build: 24 channels in three banks, L1/E1 only, APB registers and a record FIFO
module lgn_gnss_compact_top
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic               sample_strobe_i,
    input logic [SampleW-1:0] l1_i_i,
    input logic [SampleW-1:0] l1_q_i,

    input  logic [  RegAddrW-1:0] s_apb_paddr_i,
    input  logic                  s_apb_psel_i,
    input  logic                  s_apb_penable_i,
    input  logic                  s_apb_pwrite_i,
    input  logic [  RegDataW-1:0] s_apb_pwdata_i,
    input  logic [RegDataW/8-1:0] s_apb_pstrb_i,
    input  logic [           2:0] s_apb_pprot_i,
    output logic                  s_apb_pready_o,
    output logic [  RegDataW-1:0] s_apb_prdata_o,
    output logic                  s_apb_pslverr_o,

    output logic irq_o
);

  iq4_t [0:0] sample;

  assign sample[BandL1] = '{i: $signed(l1_i_i), q: $signed(l1_q_i)};

  // The core's AXI4-Lite, AXI4 and aiding ports have no logic behind them in this build
  lgn_core #(
      .NumChannels(24),
      .NumBands   (1),
      .HasDma     (1'b0),
      .HasAiding  (1'b0),
      .HasNotch   (1'b0),
      .HasAcq     (1'b1),
      .HostApb    (1'b1)
  ) u_core (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sample_strobe_i    (sample_strobe_i),
      .sample_i           (sample),
      .s_axil_awaddr_i    ('0),
      .s_axil_awprot_i    ('0),
      .s_axil_awvalid_i   (1'b0),
      .s_axil_awready_o   (),
      .s_axil_wdata_i     ('0),
      .s_axil_wstrb_i     ('0),
      .s_axil_wvalid_i    (1'b0),
      .s_axil_wready_o    (),
      .s_axil_bresp_o     (),
      .s_axil_bvalid_o    (),
      .s_axil_bready_i    (1'b0),
      .s_axil_araddr_i    ('0),
      .s_axil_arprot_i    ('0),
      .s_axil_arvalid_i   (1'b0),
      .s_axil_arready_o   (),
      .s_axil_rdata_o     (),
      .s_axil_rresp_o     (),
      .s_axil_rvalid_o    (),
      .s_axil_rready_i    (1'b0),
      .s_apb_paddr_i      (s_apb_paddr_i),
      .s_apb_psel_i       (s_apb_psel_i),
      .s_apb_penable_i    (s_apb_penable_i),
      .s_apb_pwrite_i     (s_apb_pwrite_i),
      .s_apb_pwdata_i     (s_apb_pwdata_i),
      .s_apb_pstrb_i      (s_apb_pstrb_i),
      .s_apb_pprot_i      (s_apb_pprot_i),
      .s_apb_pready_o     (s_apb_pready_o),
      .s_apb_prdata_o     (s_apb_prdata_o),
      .s_apb_pslverr_o    (s_apb_pslverr_o),
      .m_axi_awid_o       (),
      .m_axi_awaddr_o     (),
      .m_axi_awlen_o      (),
      .m_axi_awsize_o     (),
      .m_axi_awburst_o    (),
      .m_axi_awcache_o    (),
      .m_axi_awprot_o     (),
      .m_axi_awvalid_o    (),
      .m_axi_awready_i    (1'b0),
      .m_axi_wdata_o      (),
      .m_axi_wstrb_o      (),
      .m_axi_wlast_o      (),
      .m_axi_wvalid_o     (),
      .m_axi_wready_i     (1'b0),
      .m_axi_bid_i        ('0),
      .m_axi_bresp_i      ('0),
      .m_axi_bvalid_i     (1'b0),
      .m_axi_bready_o     (),
      .s_axis_aid_tdata_i ('0),
      .s_axis_aid_tvalid_i(1'b0),
      .s_axis_aid_tready_o(),
      .s_axis_aid_tlast_i (1'b0),
      .irq_o              (irq_o)
  );

endmodule
