// Formal harness of lgn_dma_ring
module lgn_dma_ring_formal
  import lgn_pkg::*;
  import lgn_meas_pkg::*;
#(
    parameter int unsigned MaxSlots = 4
) (
    input logic                clk_i,
    input logic                rst_ni,
    input ring_cfg_t           cfg_i,
    input logic                error_clear_i,
    input logic                clear_ptr_i,
    input logic                req_valid_i,
    input logic                beat_valid_i,
    input logic [AxiDataW-1:0] beat_data_i,
    input logic                beat_last_i,
    input logic                walk_done_i,
    input logic                m_axi_awready_i,
    input logic                m_axi_wready_i,
    input logic [  AxiIdW-1:0] m_axi_bid_i,
    input logic [         1:0] m_axi_bresp_i,
    input logic                m_axi_bvalid_i
);

  localparam ring_ptr_t Step = ring_ptr_t'(RecordBytes);

  ring_status_t status;
  logic run, take, drop, beat_ready, meas_record, threshold, dma_error, ring_overrun;
  logic [AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize, awprot;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic awvalid, wlast, wvalid, bready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiDataW/8-1:0] wstrb;
  logic busy;

  lgn_dma_ring u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .error_clear_i  (error_clear_i),
      .clear_ptr_i    (clear_ptr_i),
      .status_o       (status),
      .run_o          (run),
      .req_valid_i    (req_valid_i),
      .take_o         (take),
      .drop_o         (drop),
      .beat_valid_i   (beat_valid_i),
      .beat_data_i    (beat_data_i),
      .beat_last_i    (beat_last_i),
      .beat_ready_o   (beat_ready),
      .builder_busy_i (busy),
      .walk_done_i    (walk_done_i),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (bready),
      .meas_record_o  (meas_record),
      .threshold_o    (threshold),
      .dma_error_o    (dma_error),
      .ring_overrun_o (ring_overrun)
  );

  lgn_dma_ring_props u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .clear_ptr_i    (clear_ptr_i),
      .status_o       (status),
      .take_o         (take),
      .drop_o         (drop),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (bready)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // Ring of two to MaxSlots records at a fixed base and size. The host moves
  // the read pointer one written record at a time, and clears the pointers
  // of an idle ring only, with the read pointer.
  ring_cfg_t cfg_q;
  ring_ptr_t write_ptr_q;
  logic clear_q;

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
    write_ptr_q <= status.write_ptr;
    clear_q <= clear_ptr_i;
  end

  always_comb begin
    assume (cfg_i.size >= 2 * Step && cfg_i.size <= MaxSlots * Step);
    assume (cfg_i.size % Step == '0 && cfg_i.read_ptr % Step == '0);
    assume (cfg_i.read_ptr < cfg_i.size);
    assume (!clear_ptr_i || status.state == RingIdle);
    if (!init_q) begin
      assume (cfg_i.size == cfg_q.size && cfg_i.base == cfg_q.base);
      if (clear_q) assume (cfg_i.read_ptr == '0);
      else assume (cfg_i.read_ptr == cfg_q.read_ptr ||
                   (cfg_q.read_ptr != write_ptr_q &&
                    cfg_i.read_ptr == ((cfg_q.read_ptr + Step == cfg_i.size) ? '0 : cfg_q.read_ptr + Step)));
    end
  end

  lgn_builder_formal u_builder (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_i),
      .take_i      (take),
      .beat_valid_i(beat_valid_i),
      .beat_ready_i(beat_ready),
      .beat_last_i (beat_last_i),
      .busy_o      (busy)
  );

  // Memory: a response only for a burst whose address was taken. Its data may
  // still be on the way, which covers every order the AXI rules allow.
  logic [3:0] addressed_q;
  logic b_fire;
  assign b_fire = m_axi_bvalid_i && bready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addressed_q <= '0;
    end else begin
      addressed_q <= addressed_q + 4'(awvalid && m_axi_awready_i) - 4'(b_fire);
    end
  end

  always_comb assume (!m_axi_bvalid_i || addressed_q != '0);


  // Invariants that let the induction close: the pointers stay on slots of
  // the ring, the checker's slots follow the ring writer's own, and the slots
  // in flight lie between the answered and the issued slot.
  function automatic ring_ptr_t distance(ring_ptr_t from, ring_ptr_t to);
    return (to >= from) ? to - from : to + cfg_i.size - from;
  endfunction

  ring_ptr_t in_flight;
  assign in_flight = ring_ptr_t'(u_dut.outstanding_q) * Step;

  always_comb begin
    if (rst_ni && !init_q) begin
      i_issue_slot: assert (u_dut.issue_ptr_q < cfg_i.size && u_dut.issue_ptr_q % Step == '0);
      i_write_slot: assert (u_dut.write_ptr_q < cfg_i.size && u_dut.write_ptr_q % Step == '0);
      i_answer_slot: assert (u_props.answer_q < cfg_i.size && u_props.answer_q % Step == '0);
      i_burst_slot: assert (u_props.burst_slot_q < cfg_i.size && u_props.burst_slot_q % Step == '0);
      i_burst_due: assert (u_props.burst_due_q == u_dut.aw_valid_q);
      i_burst_addr: assert (!u_dut.aw_valid_q ||
                            u_dut.aw_addr_q == {cfg_i.base, PageW'(0)} + AxiAddrW'(u_props.burst_slot_q));
      i_outstanding: assert (u_dut.outstanding_q >= OutstandingW'(u_dut.aw_valid_q) &&
                             u_dut.outstanding_q <= OutstandingW'(MaxOutstanding));
      i_addressed: assert (addressed_q == 4'(u_dut.outstanding_q) - 4'(u_dut.aw_valid_q));
      i_written: assert (distance(cfg_i.read_ptr, u_dut.write_ptr_q) <= cfg_i.size - Step);
      if (u_dut.state_q == RingIdle) begin
        i_idle: assert (u_dut.outstanding_q == '0 && !u_dut.aw_valid_q);
      end else begin
        i_issue: assert (u_props.issue_q == u_dut.issue_ptr_q);
        i_answer: assert (u_dut.frozen_q || u_props.answer_q == u_dut.write_ptr_q);
        i_in_flight: assert (distance(u_props.answer_q, u_dut.issue_ptr_q) == in_flight);
        i_room: assert (distance(cfg_i.read_ptr, u_props.answer_q) + in_flight <= cfg_i.size - Step);
        i_behind: assert (distance(cfg_i.read_ptr, u_dut.write_ptr_q) <=
                          distance(cfg_i.read_ptr, u_props.answer_q));
        i_burst_issued: assert (!u_dut.aw_valid_q ||
                                u_dut.issue_ptr_q == ((u_props.burst_slot_q + Step == cfg_i.size) ? '0 :
                                                      u_props.burst_slot_q + Step));
      end
    end
  end

endmodule
