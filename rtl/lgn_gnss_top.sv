// Full build: 64 channels, L1/E1 and L5/E5a, AXI4-Lite registers and AXI4 record DMA
module lgn_gnss_top
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic               sample_strobe_i,
    input logic [SampleW-1:0] l1_i_i,
    input logic [SampleW-1:0] l1_q_i,
    input logic [SampleW-1:0] l5_i_i,
    input logic [SampleW-1:0] l5_q_i,

    input  logic [  RegAddrW-1:0] s_axil_awaddr_i,
    input  logic [           2:0] s_axil_awprot_i,
    input  logic                  s_axil_awvalid_i,
    output logic                  s_axil_awready_o,
    input  logic [  RegDataW-1:0] s_axil_wdata_i,
    input  logic [RegDataW/8-1:0] s_axil_wstrb_i,
    input  logic                  s_axil_wvalid_i,
    output logic                  s_axil_wready_o,
    output logic [           1:0] s_axil_bresp_o,
    output logic                  s_axil_bvalid_o,
    input  logic                  s_axil_bready_i,
    input  logic [  RegAddrW-1:0] s_axil_araddr_i,
    input  logic [           2:0] s_axil_arprot_i,
    input  logic                  s_axil_arvalid_i,
    output logic                  s_axil_arready_o,
    output logic [  RegDataW-1:0] s_axil_rdata_o,
    output logic [           1:0] s_axil_rresp_o,
    output logic                  s_axil_rvalid_o,
    input  logic                  s_axil_rready_i,

    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,

    output logic [  AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiDataW/8-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,

    input  logic [AxiIdW-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o,

    input  logic [127:0] s_axis_aid_tdata_i,
    input  logic         s_axis_aid_tvalid_i,
    output logic         s_axis_aid_tready_o,
    input  logic         s_axis_aid_tlast_i,

    output logic irq_o
);

  iq4_t [1:0] sample;

  assign sample[BandL1] = '{i: $signed(l1_i_i), q: $signed(l1_q_i)};
  assign sample[BandL5] = '{i: $signed(l5_i_i), q: $signed(l5_q_i)};

  lgn_core #(
      .NumChannels(64),
      .NumBands   (2),
      .HasDma     (1'b1),
      .HasAiding  (1'b1),
      .HasNotch   (1'b1),
      .HasAcq     (1'b1)
  ) u_core (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sample_strobe_i    (sample_strobe_i),
      .sample_i           (sample),
      .s_axil_awaddr_i    (s_axil_awaddr_i),
      .s_axil_awprot_i    (s_axil_awprot_i),
      .s_axil_awvalid_i   (s_axil_awvalid_i),
      .s_axil_awready_o   (s_axil_awready_o),
      .s_axil_wdata_i     (s_axil_wdata_i),
      .s_axil_wstrb_i     (s_axil_wstrb_i),
      .s_axil_wvalid_i    (s_axil_wvalid_i),
      .s_axil_wready_o    (s_axil_wready_o),
      .s_axil_bresp_o     (s_axil_bresp_o),
      .s_axil_bvalid_o    (s_axil_bvalid_o),
      .s_axil_bready_i    (s_axil_bready_i),
      .s_axil_araddr_i    (s_axil_araddr_i),
      .s_axil_arprot_i    (s_axil_arprot_i),
      .s_axil_arvalid_i   (s_axil_arvalid_i),
      .s_axil_arready_o   (s_axil_arready_o),
      .s_axil_rdata_o     (s_axil_rdata_o),
      .s_axil_rresp_o     (s_axil_rresp_o),
      .s_axil_rvalid_o    (s_axil_rvalid_o),
      .s_axil_rready_i    (s_axil_rready_i),
      .m_axi_awid_o       (m_axi_awid_o),
      .m_axi_awaddr_o     (m_axi_awaddr_o),
      .m_axi_awlen_o      (m_axi_awlen_o),
      .m_axi_awsize_o     (m_axi_awsize_o),
      .m_axi_awburst_o    (m_axi_awburst_o),
      .m_axi_awcache_o    (m_axi_awcache_o),
      .m_axi_awprot_o     (m_axi_awprot_o),
      .m_axi_awvalid_o    (m_axi_awvalid_o),
      .m_axi_awready_i    (m_axi_awready_i),
      .m_axi_wdata_o      (m_axi_wdata_o),
      .m_axi_wstrb_o      (m_axi_wstrb_o),
      .m_axi_wlast_o      (m_axi_wlast_o),
      .m_axi_wvalid_o     (m_axi_wvalid_o),
      .m_axi_wready_i     (m_axi_wready_i),
      .m_axi_bid_i        (m_axi_bid_i),
      .m_axi_bresp_i      (m_axi_bresp_i),
      .m_axi_bvalid_i     (m_axi_bvalid_i),
      .m_axi_bready_o     (m_axi_bready_o),
      .s_axis_aid_tdata_i (s_axis_aid_tdata_i),
      .s_axis_aid_tvalid_i(s_axis_aid_tvalid_i),
      .s_axis_aid_tready_o(s_axis_aid_tready_o),
      .s_axis_aid_tlast_i (s_axis_aid_tlast_i),
      .irq_o              (irq_o)
  );

endmodule
