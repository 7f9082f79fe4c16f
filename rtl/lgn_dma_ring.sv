// DMA ring writer. We give each offered record the next ring slot and write it
// as one 16-beat burst, or drop it when that slot would make the write pointer
// reach the read pointer. An issue pointer hands out slots ahead of the write
// pointer, which moves only as OKAY responses return. An error response stops
// the ring with the write pointer left on the failed record.
`include "lgn_assert.svh"

module lgn_dma_ring
  import lgn_pkg::*;
  import lgn_meas_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  ring_cfg_t    cfg_i,
    input  logic         error_clear_i,
    input  logic         clear_ptr_i,
    output ring_status_t status_o,
    output logic         run_o,

    input  logic                req_valid_i,
    output logic                take_o,
    output logic                drop_o,
    input  logic                beat_valid_i,
    input  logic [AxiDataW-1:0] beat_data_i,
    input  logic                beat_last_i,
    output logic                beat_ready_o,
    input  logic                builder_busy_i,
    input  logic                walk_done_i,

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

    output logic meas_record_o,
    output logic threshold_o,
    output logic dma_error_o,
    output logic ring_overrun_o
);

  localparam int unsigned BeatFifoDepth = 4;
  localparam ring_ptr_t RecordStep = ring_ptr_t'(RecordBytes);

  ring_state_e state_q;
  ring_ptr_t issue_ptr_q, write_ptr_q;
  ring_ptr_t issue_next, write_next;
  logic [OutstandingW-1:0] outstanding_q;
  logic [SeqW-1:0] issue_seq_q, resp_seq_q, done_seq_q;
  logic done_wait_q;
  logic error_q, frozen_q;
  logic [1:0] error_resp_q;
  logic ring_full, can_issue, b_fire, b_error, b_first_error, drained;

  logic aw_valid_q;
  logic [AxiAddrW-1:0] aw_addr_q;
  logic [AxiAddrW-1:PageW] slot_page;

  logic fifo_empty, fifo_full, fifo_overflow, fifo_pop;
  logic [$clog2(BeatFifoDepth+1)-1:0] fifo_count;
  logic [AxiDataW:0] fifo_data;
  logic w_valid_q, w_last_q;
  logic [AxiDataW-1:0] w_data_q;
  logic bready_q;

  logic [RingPtrW:0] fill_diff_q;
  ring_ptr_t fill_q;
  logic above_q, above_prev_q;

  // Slot arithmetic
  assign issue_next = (issue_ptr_q + RecordStep == cfg_i.size) ? '0 : issue_ptr_q + RecordStep;
  assign write_next = (write_ptr_q + RecordStep == cfg_i.size) ? '0 : write_ptr_q + RecordStep;
  assign ring_full = (issue_next == cfg_i.read_ptr);

  // Response side
  assign b_fire = m_axi_bvalid_i && bready_q;
  assign b_error = b_fire && m_axi_bresp_i[1];
  assign b_first_error = b_error && !frozen_q;

  // Record admission
  assign can_issue = (state_q == RingRun) && !frozen_q && !b_error && !aw_valid_q &&
                     (outstanding_q < OutstandingW'(MaxOutstanding));
  assign drop_o = req_valid_i && (state_q == RingRun) && !frozen_q && ring_full;
  assign take_o = req_valid_i && !ring_full && can_issue;
  assign run_o = (state_q == RingRun) && !frozen_q;
  assign ring_overrun_o = drop_o;

  // Ring state
  assign drained = (outstanding_q == '0) && !builder_busy_i && fifo_empty && !w_valid_q &&
                   !aw_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RingIdle;
      issue_ptr_q <= '0;
      write_ptr_q <= '0;
      outstanding_q <= '0;
      issue_seq_q <= '0;
      resp_seq_q <= '0;
      error_q <= 1'b0;
      frozen_q <= 1'b0;
      error_resp_q <= '0;
    end else begin
      case (state_q)
        RingIdle: begin
          if (cfg_i.enable && !error_q) begin
            state_q <= RingRun;
            issue_ptr_q <= write_ptr_q;
            frozen_q <= 1'b0;
          end
        end
        RingRun: begin
          if (!cfg_i.enable || frozen_q || b_error) state_q <= RingStop;
        end
        RingStop: begin
          if (drained) state_q <= RingIdle;
        end
        default: state_q <= RingIdle;
      endcase

      if (take_o) begin
        issue_ptr_q <= issue_next;
        issue_seq_q <= issue_seq_q + 1'b1;
      end
      outstanding_q <= outstanding_q + OutstandingW'(take_o) - OutstandingW'(b_fire);

      if (b_fire) begin
        resp_seq_q <= resp_seq_q + 1'b1;
        if (!frozen_q && !b_error) write_ptr_q <= write_next;
      end

      // Software can clear the error flag while the ring still drains, so the write pointer
      // stays frozen on its own flag until the ring restarts.
      if (b_first_error) begin
        frozen_q <= 1'b1;
        error_q <= 1'b1;
        error_resp_q <= m_axi_bresp_i;
      end else if (error_clear_i) begin
        error_q <= 1'b0;
      end

      if (clear_ptr_i) begin
        issue_ptr_q <= '0;
        write_ptr_q <= '0;
      end
    end
  end

  assign dma_error_o = b_first_error;

  // Measurement completion, once the last record of a walk is acknowledged
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wait_q <= 1'b0;
      done_seq_q  <= '0;
    end else begin
      if (walk_done_i) begin
        done_wait_q <= 1'b1;
        done_seq_q  <= issue_seq_q;
      end else if (done_wait_q && (frozen_q || b_error)) begin
        done_wait_q <= 1'b0;
      end else if (meas_record_o) begin
        done_wait_q <= 1'b0;
      end
    end
  end

  assign meas_record_o = done_wait_q && !walk_done_i && !frozen_q && !b_error &&
                         (resp_seq_q == done_seq_q);

  // Write address channel
  assign slot_page = cfg_i.base + (AxiAddrW - PageW)'(issue_ptr_q[RingPtrW-1:PageW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
    end else begin
      if (take_o) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= {slot_page, issue_ptr_q[PageW-1:0]};
      end else if (m_axi_awready_i) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = aw_addr_q;
  assign m_axi_awlen_o = 8'(BeatsPerRecord - 1);
  assign m_axi_awsize_o = 3'($clog2(BeatBytes));
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o = 3'b000;
  assign m_axi_awvalid_o = aw_valid_q;

  // Write data channel
  lgn_fifo #(
      .Width(AxiDataW + 1),
      .Depth(BeatFifoDepth)
  ) u_beats (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (beat_valid_i && !fifo_full),
      .data_i    ({beat_last_i, beat_data_i}),
      .pop_i     (fifo_pop),
      .data_o    (fifo_data),
      .empty_o   (fifo_empty),
      .full_o    (fifo_full),
      .overflow_o(fifo_overflow),
      .count_o   (fifo_count)
  );

  assign beat_ready_o = !fifo_full;
  assign fifo_pop = !fifo_empty && (!w_valid_q || m_axi_wready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
      w_data_q  <= '0;
      bready_q  <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      if (fifo_pop) begin
        w_valid_q <= 1'b1;
        {w_last_q, w_data_q} <= fifo_data;
      end else if (m_axi_wready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_wdata_o  = w_data_q;
  assign m_axi_wstrb_o  = '1;
  assign m_axi_wlast_o  = w_last_q;
  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_bready_o = bready_q;

  // Ring fill and threshold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_diff_q <= '0;
      fill_q <= '0;
      above_q <= 1'b0;
      above_prev_q <= 1'b0;
    end else begin
      fill_diff_q <= {1'b0, write_ptr_q} - {1'b0, cfg_i.read_ptr};
      fill_q <= fill_diff_q[RingPtrW] ? fill_diff_q[RingPtrW-1:0] + cfg_i.size :
                                        fill_diff_q[RingPtrW-1:0];
      above_q <= (cfg_i.threshold != '0) && (fill_q >= cfg_i.threshold);
      above_prev_q <= above_q;
    end
  end

  assign threshold_o = above_q && !above_prev_q;

  // Every burst uses ID 0, so responses come back in order and the ID needs no check
  logic unused_ring;
  assign unused_ring = ^{m_axi_bid_i, fifo_count};

  // Status
  assign status_o.state = state_q;
  assign status_o.error = error_q;
  assign status_o.error_resp = error_resp_q;
  assign status_o.outstanding = outstanding_q;
  assign status_o.write_ptr = write_ptr_q;

  // AXI and ring invariants
`ifndef SYNTHESIS
  function automatic ring_ptr_t ring_distance(ring_ptr_t from, ring_ptr_t to);
    return (to >= from) ? to - from : to + cfg_i.size - from;
  endfunction
`endif

  `LGN_ASSERT_STABLE(a_aw_stable, m_axi_awvalid_o, m_axi_awready_i, m_axi_awaddr_o)
  `LGN_ASSERT_STABLE(a_w_stable, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wlast_o})
  `LGN_ASSERT(a_awlen, m_axi_awvalid_o |-> m_axi_awlen_o == 8'(BeatsPerRecord - 1))
  `LGN_ASSERT(a_no_page_cross,
              m_axi_awvalid_o |-> m_axi_awaddr_o[PageW-1:0] <= (PageW)'(4096 - RecordBytes))
  `LGN_ASSERT(a_outstanding_bound, outstanding_q <= OutstandingW'(MaxOutstanding))
  `LGN_ASSERT_NEVER(a_response_unexpected, b_fire && outstanding_q == '0)
  `LGN_ASSERT_NEVER(a_beat_fifo_overflow, fifo_overflow)
  `LGN_ASSERT_NEVER(a_slot_on_read_ptr, take_o && issue_next == cfg_i.read_ptr)
  `LGN_ASSERT(a_unread_kept, state_q == RingIdle || ring_distance(cfg_i.read_ptr, write_ptr_q
              ) <= ring_distance(cfg_i.read_ptr, issue_ptr_q))
  `LGN_ASSERT(a_slots_bound, ring_distance(cfg_i.read_ptr, issue_ptr_q) <= cfg_i.size - RecordStep)
  `LGN_ASSERT(a_write_behind_issue,
              state_q == RingRun && outstanding_q == '0 && !frozen_q |-> write_ptr_q == issue_ptr_q)
  `LGN_ASSERT_KNOWN(a_valid_known, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_bready_o})

endmodule
