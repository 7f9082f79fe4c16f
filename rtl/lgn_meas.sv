// Measurement, record and DMA unit: the timebase, the record builder, the
// ring writer or (without DMA) the record FIFO, and the registers of region 0x02000.
`include "lgn_assert.svh"

module lgn_meas
  import lgn_pkg::*;
  import lgn_meas_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    // The ring writer on AXI4, or the record FIFO read through the registers
    parameter bit          HasDma      = 1'b1,
    // Period floor in samples, smaller register writes are raised to it
    parameter int unsigned MinPeriod   = 48000,
    // Cycles from the load of a measurement sample to the first shadow read
    parameter int unsigned WalkDelay   = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  sample_bus_t                                  bus_i,
    input  logic         [      SlotW-1:0]               slot_i,
    input  logic                                         slot_valid_i,
    output logic                                         meas_latch_o,
    input  meas_shadow_t [NumChannels-1:0]               shadow_i,
    input  logic                                         rec_valid_i,
    input  epoch_dump_t                                  dump_i,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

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

    output logic [NumIrq-1:0] irq_event_o
);

  localparam logic [31:0] MinPeriodWord = MinPeriod;

  // Registers
  logic tb_enable_q;
  logic [31:0] tb_period_q;
  sample_index_t tb_first_q;
  logic dma_enable_q;
  logic [AxiAddrW-1:PageW] ring_base_q;
  ring_ptr_t ring_size_q, read_ptr_q, threshold_q;
  logic [DropCountW-1:0] ring_drop_count_q, meas_overrun_count_q, dump_drop_count_q;
  reg_rsp_t rsp_q;

  // Internal connections
  logic meas_start;
  sample_index_t meas_index;
  ring_cfg_t ring_cfg;
  ring_status_t ring_status;
  logic run, error_clear, clear_ptr;
  logic req_valid, take, drop;
  logic beat_valid, beat_last, beat_ready, builder_busy, walk_done;
  logic [AxiDataW-1:0] beat_data;
  logic meas_overrun, dump_drop;
  logic [DumpRecW:0] buffer_count;
  logic meas_record, threshold, dma_error, ring_overrun;
  logic [NumIrq-1:0] irq_event_q;
  reg_req_t fifo_req;
  reg_rsp_t fifo_rsp;
  logic fifo_overrun, fifo_offset, ring_offset;

  lgn_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bus_valid_i (bus_i.valid),
      .bus_index_i (bus_i.index),
      .slot_i      (slot_i),
      .slot_valid_i(slot_valid_i),
      .enable_i    (tb_enable_q),
      .period_i    (tb_period_q),
      .first_i     (tb_first_q),
      .meas_latch_o(meas_latch_o),
      .meas_start_o(meas_start),
      .meas_index_o(meas_index)
  );

  lgn_record_builder #(
      .NumChannels(NumChannels),
      .WalkDelay  (WalkDelay)
  ) u_builder (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (run),
      .meas_start_i  (meas_start),
      .meas_index_i  (meas_index),
      .shadow_i      (shadow_i),
      .rec_valid_i   (rec_valid_i),
      .dump_i        (dump_i),
      .req_valid_o   (req_valid),
      .take_i        (take),
      .drop_i        (drop),
      .beat_valid_o  (beat_valid),
      .beat_data_o   (beat_data),
      .beat_last_o   (beat_last),
      .beat_ready_i  (beat_ready),
      .busy_o        (builder_busy),
      .walk_done_o   (walk_done),
      .meas_overrun_o(meas_overrun),
      .dump_drop_o   (dump_drop),
      .buffer_count_o(buffer_count)
  );

  assign ring_cfg.enable = dma_enable_q;
  assign ring_cfg.base = ring_base_q;
  assign ring_cfg.size = ring_size_q;
  assign ring_cfg.threshold = threshold_q;
  assign ring_cfg.read_ptr = read_ptr_q;

  if (HasDma) begin : g_ring
    lgn_dma_ring u_ring (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .cfg_i          (ring_cfg),
        .error_clear_i  (error_clear),
        .clear_ptr_i    (clear_ptr),
        .status_o       (ring_status),
        .run_o          (run),
        .req_valid_i    (req_valid),
        .take_o         (take),
        .drop_o         (drop),
        .beat_valid_i   (beat_valid),
        .beat_data_i    (beat_data),
        .beat_last_i    (beat_last),
        .beat_ready_o   (beat_ready),
        .builder_busy_i (builder_busy),
        .walk_done_i    (walk_done),
        .m_axi_awid_o   (m_axi_awid_o),
        .m_axi_awaddr_o (m_axi_awaddr_o),
        .m_axi_awlen_o  (m_axi_awlen_o),
        .m_axi_awsize_o (m_axi_awsize_o),
        .m_axi_awburst_o(m_axi_awburst_o),
        .m_axi_awcache_o(m_axi_awcache_o),
        .m_axi_awprot_o (m_axi_awprot_o),
        .m_axi_awvalid_o(m_axi_awvalid_o),
        .m_axi_awready_i(m_axi_awready_i),
        .m_axi_wdata_o  (m_axi_wdata_o),
        .m_axi_wstrb_o  (m_axi_wstrb_o),
        .m_axi_wlast_o  (m_axi_wlast_o),
        .m_axi_wvalid_o (m_axi_wvalid_o),
        .m_axi_wready_i (m_axi_wready_i),
        .m_axi_bid_i    (m_axi_bid_i),
        .m_axi_bresp_i  (m_axi_bresp_i),
        .m_axi_bvalid_i (m_axi_bvalid_i),
        .m_axi_bready_o (m_axi_bready_o),
        .meas_record_o  (meas_record),
        .threshold_o    (threshold),
        .dma_error_o    (dma_error),
        .ring_overrun_o (ring_overrun)
    );

    logic unused_fifo_req;

    assign unused_fifo_req = ^fifo_req;
    assign fifo_rsp = '0;
    assign fifo_overrun = 1'b0;
  end else begin : g_fifo
    lgn_record_fifo u_fifo (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .run_o        (run),
        .req_valid_i  (req_valid),
        .take_o       (take),
        .drop_o       (drop),
        .beat_valid_i (beat_valid),
        .beat_data_i  (beat_data),
        .beat_last_i  (beat_last),
        .beat_ready_o (beat_ready),
        .reg_req_i    (fifo_req),
        .reg_rsp_o    (fifo_rsp),
        .meas_record_o(meas_record),
        .overrun_o    (fifo_overrun)
    );

    // No AXI4 master: the ring registers are refused and the ring status stays idle
    logic unused_ring;

    assign unused_ring = ^{ring_cfg, error_clear, clear_ptr, builder_busy, walk_done, m_axi_awready_i,
                           m_axi_wready_i, m_axi_bid_i, m_axi_bresp_i, m_axi_bvalid_i};
    assign ring_status = '0;
    assign threshold = 1'b0;
    assign dma_error = 1'b0;
    assign ring_overrun = 1'b0;
    assign m_axi_awid_o = '0;
    assign m_axi_awaddr_o = '0;
    assign m_axi_awlen_o = '0;
    assign m_axi_awsize_o = '0;
    assign m_axi_awburst_o = '0;
    assign m_axi_awcache_o = '0;
    assign m_axi_awprot_o = '0;
    assign m_axi_awvalid_o = 1'b0;
    assign m_axi_wdata_o = '0;
    assign m_axi_wstrb_o = '0;
    assign m_axi_wlast_o = 1'b0;
    assign m_axi_wvalid_o = 1'b0;
    assign m_axi_bready_o = 1'b0;
  end

  // The timebase needs only the index of the bus sample
  logic unused_bands;
  assign unused_bands = ^bus_i.band;

  // Register access
  logic accept, do_write, write_error, read_error;
  logic [11:0] offset;
  logic [RegDataW-1:0] wdata, rdata;
  logic ring_idle;
  logic read_ptr_forward;

  // The FIFO answers its own offsets, and a build without DMA refuses the ring's
  assign fifo_offset = (reg_req_i.addr[11:4] == RegFifoCtrl[11:4]);
  assign ring_offset = (reg_req_i.addr[11:0] >= RegDmaCtrl) && (reg_req_i.addr[11:0] <= RegRingDropCount);
  assign accept = reg_req_i.valid && !rsp_q.ready && !(fifo_offset && !HasDma);

  always_comb begin
    fifo_req = reg_req_i;
    fifo_req.valid = reg_req_i.valid && fifo_offset && !HasDma;
  end
  assign do_write = accept && reg_req_i.write && !write_error;
  assign offset = reg_req_i.addr[11:0];
  assign wdata = reg_req_i.wdata;
  assign ring_idle = !dma_enable_q && (ring_status.state == RingIdle);

  // The read pointer may only move forward over acknowledged records, so a new value must lie
  // in the circular range from READ_PTR to WRITE_PTR.
  assign read_ptr_forward = (read_ptr_q <= ring_status.write_ptr) ?
      (wdata >= read_ptr_q) && (wdata <= ring_status.write_ptr) :
      (wdata >= read_ptr_q) || (wdata <= ring_status.write_ptr);

  // Write checks
  always_comb begin
    write_error = 1'b0;
    case (offset)
      RegTbCtrl, RegTbPeriod, RegTbFirstLo, RegTbFirstHi, RegDmaCtrl, RegThreshold,
      RegRingDropCount, RegMeasOverrunCount, RegDumpDropCount:
      write_error = 1'b0;
      RegRingBaseLo: write_error = !ring_idle || (wdata[PageW-1:0] != '0);
      RegRingBaseHi: write_error = !ring_idle;
      RegRingSize: write_error = !ring_idle || (wdata[PageW-1:0] != '0) || (wdata == '0);
      RegReadPtr:
      write_error = (wdata[RecordOffsetW-1:0] != '0) || (wdata >= ring_size_q) || !read_ptr_forward;
      default: write_error = 1'b1;
    endcase
    if (!HasDma && ring_offset) write_error = 1'b1;
  end

  // Read mux
  always_comb begin
    rdata = '0;
    read_error = 1'b0;
    case (offset)
      RegTbCtrl: rdata[0] = tb_enable_q;
      RegTbPeriod: rdata = tb_period_q;
      RegTbFirstLo: rdata = tb_first_q[31:0];
      RegTbFirstHi: rdata = tb_first_q[63:32];
      RegDmaCtrl: rdata[0] = dma_enable_q;
      RegDmaStatus: begin
        rdata[1:0] = ring_status.state;
        rdata[2] = ring_status.error;
        rdata[5:4] = ring_status.error_resp;
        rdata[8+:OutstandingW] = ring_status.outstanding;
        rdata[16+:DumpRecW+1] = buffer_count;
      end
      RegRingBaseLo: rdata = {ring_base_q[31:PageW], {PageW{1'b0}}};
      RegRingBaseHi: rdata = 32'(ring_base_q[AxiAddrW-1:32]);
      RegRingSize: rdata = ring_size_q;
      RegWritePtr: rdata = ring_status.write_ptr;
      RegReadPtr: rdata = read_ptr_q;
      RegThreshold: rdata = threshold_q;
      RegRingDropCount: rdata = 32'(ring_drop_count_q);
      RegMeasOverrunCount: rdata = 32'(meas_overrun_count_q);
      RegDumpDropCount: rdata = 32'(dump_drop_count_q);
      default: read_error = 1'b1;
    endcase
    if (!HasDma && ring_offset) read_error = 1'b1;
  end

  assign error_clear = do_write && (offset == RegDmaCtrl) && wdata[0];
  assign clear_ptr = do_write && ((offset == RegRingBaseLo) || (offset == RegRingBaseHi) ||
                                  (offset == RegRingSize));

  // The clear is applied after the increment, to keep the register decode off the carry chain
  function automatic logic [DropCountW-1:0] count_next(logic [DropCountW-1:0] count, logic clear,
                                                       logic event_in);
    if (clear) return DropCountW'(event_in);
    return (event_in && (count != '1)) ? count + 1'b1 : count;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_enable_q <= 1'b0;
      tb_period_q <= MinPeriodWord;
      tb_first_q <= '0;
      dma_enable_q <= 1'b0;
      ring_base_q <= '0;
      ring_size_q <= ring_ptr_t'(4096);
      read_ptr_q <= '0;
      threshold_q <= '0;
      ring_drop_count_q <= '0;
      meas_overrun_count_q <= '0;
      dump_drop_count_q <= '0;
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= accept;
      rsp_q.error <= accept && (reg_req_i.write ? write_error : read_error);
      rsp_q.rdata <= (accept && !reg_req_i.write) ? rdata : '0;

      if (do_write) begin
        case (offset)
          RegTbCtrl: tb_enable_q <= wdata[0];
          RegTbPeriod: tb_period_q <= (wdata < MinPeriodWord) ? MinPeriodWord : wdata;
          RegTbFirstLo: tb_first_q[31:0] <= wdata;
          RegTbFirstHi: tb_first_q[63:32] <= wdata;
          RegDmaCtrl: dma_enable_q <= wdata[0];
          RegRingBaseLo: ring_base_q[31:PageW] <= wdata[31:PageW];
          RegRingBaseHi: ring_base_q[AxiAddrW-1:32] <= wdata[AxiAddrW-33:0];
          RegRingSize: ring_size_q <= wdata;
          RegReadPtr: read_ptr_q <= wdata;
          RegThreshold: threshold_q <= wdata;
          default: ;
        endcase
      end
      if (clear_ptr) read_ptr_q <= '0;

      // An error stops the ring and takes the enable away
      if (dma_error) dma_enable_q <= 1'b0;

      ring_drop_count_q <= count_next(
          ring_drop_count_q, do_write && (offset == RegRingDropCount), ring_overrun
      );
      meas_overrun_count_q <= count_next(
          meas_overrun_count_q, do_write && (offset == RegMeasOverrunCount), meas_overrun
      );
      dump_drop_count_q <= count_next(
          dump_drop_count_q, do_write && (offset == RegDumpDropCount), dump_drop
      );
    end
  end

  assign reg_rsp_o = '{
          ready: rsp_q.ready || fifo_rsp.ready,
          error: rsp_q.error || fifo_rsp.error,
          rdata: rsp_q.rdata | fifo_rsp.rdata
      };

  // Event pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_event_q <= '0;
    end else begin
      irq_event_q <= '0;
      irq_event_q[IrqMeasRecord] <= meas_record;
      irq_event_q[IrqRingThreshold] <= threshold;
      irq_event_q[IrqDmaError] <= dma_error;
      irq_event_q[IrqRingOverrun] <= ring_overrun;
      irq_event_q[IrqMeasOverrun] <= meas_overrun;
      irq_event_q[IrqDumpRecordDrop] <= dump_drop;
      irq_event_q[IrqRecordFifo] <= fifo_overrun;
    end
  end

  assign irq_event_o = irq_event_q;

  `LGN_ASSERT(a_rsp_one_cycle, rsp_q.ready |=> !rsp_q.ready)
  `LGN_ASSERT(a_req_held, reg_req_i.valid && !reg_rsp_o.ready |=> reg_req_i.valid)
  `LGN_ASSERT_KNOWN(a_rsp_known, rsp_q.ready)
  `LGN_ASSERT(a_read_ptr_in_ring, read_ptr_q < ring_size_q)

endmodule
