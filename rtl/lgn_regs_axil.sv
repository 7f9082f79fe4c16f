// AXI4-Lite slave. Write address, write data and read address each go into a
// one-entry slot as soon as it is free, so AW and W are accepted independently. One
// access at a time leaves the slots, with reads and writes taking turns, and goes to
// the register sequencer, whose answer becomes the B or R response.
`include "lgn_assert.svh"

module lgn_regs_axil
  import lgn_pkg::*;
  import lgn_host_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    parameter int unsigned NumBands = 2,
    parameter bit HasDma = 1'b1,
    parameter bit HasAiding = 1'b1,
    parameter bit HasNotch = 1'b1,
    parameter bit HasAcq = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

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

    output reg_req_t [NumRegPorts-1:0] unit_req_o,
    input  reg_rsp_t [NumRegPorts-1:0] unit_rsp_i,

    input  logic          [     NumIrq-1:0]                irq_event_i,
    input  logic          [NumCounters-1:0][CountIncW-1:0] count_inc_i,
    output logic                                           irq_o,
    input  sample_index_t                                  sample_index_i,
    output logic          [   MaxBands-1:0][CarrFreqW-1:0] band_if_o
);

  // Input slots
  logic aw_full_q, aw_full_d, aw_ready_q;
  logic w_full_q, w_full_d, w_ready_q;
  logic ar_full_q, ar_full_d, ar_ready_q;
  logic [RegAddrW-1:0] aw_addr_q, ar_addr_q;
  logic [RegDataW-1:0] w_data_q;
  logic [RegDataW/8-1:0] w_strb_q;

  // Access handed to the sequencer
  logic prefer_write_q;
  logic write_q;
  logic start_write, start_read, start;
  logic write_waiting, read_waiting;
  logic busy, done, done_error;
  logic [RegDataW-1:0] done_rdata;

  // Responses
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic rvalid_q;
  logic [1:0] rresp_q;
  logic [RegDataW-1:0] rdata_q;

  // Slot handshakes
  always_comb begin
    aw_full_d = aw_full_q;
    w_full_d  = w_full_q;
    ar_full_d = ar_full_q;
    if (s_axil_awvalid_i && aw_ready_q) aw_full_d = 1'b1;
    if (s_axil_wvalid_i && w_ready_q) w_full_d = 1'b1;
    if (s_axil_arvalid_i && ar_ready_q) ar_full_d = 1'b1;
    if (start_write) begin
      aw_full_d = 1'b0;
      w_full_d  = 1'b0;
    end
    if (start_read) ar_full_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q  <= 1'b0;
      w_full_q   <= 1'b0;
      ar_full_q  <= 1'b0;
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      ar_ready_q <= 1'b0;
      aw_addr_q  <= '0;
      ar_addr_q  <= '0;
      w_data_q   <= '0;
      w_strb_q   <= '0;
    end else begin
      aw_full_q  <= aw_full_d;
      w_full_q   <= w_full_d;
      ar_full_q  <= ar_full_d;
      aw_ready_q <= !aw_full_d;
      w_ready_q  <= !w_full_d;
      ar_ready_q <= !ar_full_d;
      if (s_axil_awvalid_i && aw_ready_q) aw_addr_q <= s_axil_awaddr_i;
      if (s_axil_arvalid_i && ar_ready_q) ar_addr_q <= s_axil_araddr_i;
      if (s_axil_wvalid_i && w_ready_q) begin
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end
    end
  end

  // Read and write take turns
  assign write_waiting = aw_full_q && w_full_q && !bvalid_q;
  assign read_waiting = ar_full_q && !rvalid_q;
  assign start_write = !busy && write_waiting && (prefer_write_q || !read_waiting);
  assign start_read = !busy && read_waiting && !(prefer_write_q && write_waiting);
  assign start = start_write || start_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_q <= 1'b0;
      write_q <= 1'b0;
    end else if (start) begin
      prefer_write_q <= !start_write;
      write_q <= start_write;
    end
  end

  lgn_regs_global #(
      .NumChannels(NumChannels),
      .NumBands   (NumBands),
      .HasDma     (HasDma),
      .HasAiding  (HasAiding),
      .HasNotch   (HasNotch),
      .HasAcq     (HasAcq)
  ) u_global (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start),
      .start_write_i    (start_write),
      .start_addr_i     (start_write ? aw_addr_q : ar_addr_q),
      .start_wdata_i    (w_data_q),
      .start_strb_full_i(w_strb_q == '1),
      .busy_o           (busy),
      .done_o           (done),
      .done_error_o     (done_error),
      .done_rdata_o     (done_rdata),
      .unit_req_o       (unit_req_o),
      .unit_rsp_i       (unit_rsp_i),
      .irq_event_i      (irq_event_i),
      .count_inc_i      (count_inc_i),
      .irq_o            (irq_o),
      .sample_index_i   (sample_index_i),
      .band_if_o        (band_if_o)
  );

  // Responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RespOkay;
      rvalid_q <= 1'b0;
      rresp_q  <= RespOkay;
      rdata_q  <= '0;
    end else begin
      if (s_axil_bready_i) bvalid_q <= 1'b0;
      if (s_axil_rready_i) rvalid_q <= 1'b0;
      if (done && write_q) begin
        bvalid_q <= 1'b1;
        bresp_q  <= done_error ? RespSlvErr : RespOkay;
      end
      if (done && !write_q) begin
        rvalid_q <= 1'b1;
        rresp_q  <= done_error ? RespSlvErr : RespOkay;
        rdata_q  <= done_rdata;
      end
    end
  end

  assign s_axil_awready_o = aw_ready_q;
  assign s_axil_wready_o  = w_ready_q;
  assign s_axil_arready_o = ar_ready_q;
  assign s_axil_bvalid_o  = bvalid_q;
  assign s_axil_bresp_o   = bresp_q;
  assign s_axil_rvalid_o  = rvalid_q;
  assign s_axil_rresp_o   = rresp_q;
  assign s_axil_rdata_o   = rdata_q;

  // Protocol checks
  `LGN_ASSERT_STABLE(a_aw_stable, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i)
  `LGN_ASSERT_STABLE(a_w_stable, s_axil_wvalid_i, s_axil_wready_o, {s_axil_wdata_i, s_axil_wstrb_i})
  `LGN_ASSERT_STABLE(a_ar_stable, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i)
  `LGN_ASSERT_STABLE(a_b_stable, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `LGN_ASSERT_STABLE(a_r_stable, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o})
  `LGN_ASSERT_KNOWN(a_axil_valid_known, {s_axil_awvalid_i, s_axil_wvalid_i, s_axil_arvalid_i})
  `LGN_ASSERT_KNOWN(a_axil_ready_known, {s_axil_bready_i, s_axil_rready_i})

`ifndef SYNTHESIS
  // Outstanding transfers, to check that no response comes without a request
  int unsigned aw_taken, w_taken, ar_taken, b_given, r_given;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_taken <= 0;
      w_taken  <= 0;
      ar_taken <= 0;
      b_given  <= 0;
      r_given  <= 0;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) aw_taken <= aw_taken + 1;
      if (s_axil_wvalid_i && s_axil_wready_o) w_taken <= w_taken + 1;
      if (s_axil_arvalid_i && s_axil_arready_o) ar_taken <= ar_taken + 1;
      if (s_axil_bvalid_o && s_axil_bready_i) b_given <= b_given + 1;
      if (s_axil_rvalid_o && s_axil_rready_i) r_given <= r_given + 1;
    end
  end

  `LGN_ASSERT(a_b_requested, s_axil_bvalid_o |-> (aw_taken > b_given) && (w_taken > b_given))
  `LGN_ASSERT(a_r_requested, s_axil_rvalid_o |-> (ar_taken > r_given))

  // An access that leaves the slots gets its response within the answer bound
  int unsigned answer_wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) answer_wait_q <= 0;
    else if (start || done || !busy) answer_wait_q <= 0;
    else answer_wait_q <= answer_wait_q + 1;
  end

  `LGN_ASSERT(a_answer_bound, answer_wait_q <= RegAnswerCycles)
`endif

endmodule
