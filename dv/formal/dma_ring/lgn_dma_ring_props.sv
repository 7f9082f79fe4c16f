// Properties of lgn_dma_ring, for the proof and bound into the testbench
`include "lgn_prop.svh"

module lgn_dma_ring_props
  import lgn_pkg::*;
  import lgn_meas_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ring_cfg_t    cfg_i,
    input logic         clear_ptr_i,
    input ring_status_t status_o,
    input logic         take_o,
    input logic         drop_o,

    input logic [AxiAddrW-1:0] m_axi_awaddr_o,
    input logic                m_axi_awvalid_o,
    input logic                m_axi_awready_i,
    input logic [         1:0] m_axi_bresp_i,
    input logic                m_axi_bvalid_i,
    input logic                m_axi_bready_o
);

  localparam ring_ptr_t Step = ring_ptr_t'(RecordBytes);

  function automatic ring_ptr_t next_slot(ring_ptr_t slot);
    return (slot + Step == cfg_i.size) ? '0 : slot + Step;
  endfunction

  // Slots ahead of the read pointer, in ring order
  function automatic ring_ptr_t distance(ring_ptr_t slot);
    return (slot >= cfg_i.read_ptr) ? slot - cfg_i.read_ptr : slot + cfg_i.size - cfg_i.read_ptr;
  endfunction

  logic aw_fire, b_fire, b_okay;
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;
  assign b_okay = b_fire && !m_axi_bresp_i[1];

  // Slots in the order the records were taken and answered. An idle ring
  // starts again from its write pointer.
  ring_ptr_t issue_q, answer_q, burst_slot_q, write_ptr_q, answered_q;
  logic burst_due_q, moved_q, cleared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      answer_q <= '0;
      burst_slot_q <= '0;
      burst_due_q <= 1'b0;
      write_ptr_q <= '0;
      answered_q <= '0;
      moved_q <= 1'b0;
      cleared_q <= 1'b0;
    end else begin
      if (status_o.state == RingIdle) begin
        issue_q <= clear_ptr_i ? '0 : status_o.write_ptr;
        answer_q <= clear_ptr_i ? '0 : status_o.write_ptr;
      end else begin
        if (take_o) issue_q <= next_slot(issue_q);
        if (b_fire) answer_q <= next_slot(answer_q);
      end
      if (take_o) begin
        burst_slot_q <= issue_q;
        burst_due_q <= 1'b1;
      end else if (aw_fire) begin
        burst_due_q <= 1'b0;
      end
      write_ptr_q <= status_o.write_ptr;
      answered_q <= answer_q;
      moved_q <= b_okay;
      cleared_q <= clear_ptr_i;
    end
  end

  // A record is taken only into a slot that holds no unread record and that
  // leaves the write pointer short of the read pointer, and dropped only when
  // no such slot is left.
  `LGN_PROP(p_take_free, !take_o || (next_slot(issue_q) != cfg_i.read_ptr &&
                                     distance(issue_q) >= distance(status_o.write_ptr)))
  `LGN_PROP(p_drop_full, !drop_o || next_slot(issue_q) == cfg_i.read_ptr)

  // One burst for every record taken, to its own slot, in the order taken
  `LGN_PROP(p_burst_taken, !aw_fire || burst_due_q)
  `LGN_PROP(p_burst_slot, !aw_fire || m_axi_awaddr_o == {cfg_i.base, PageW'(0)} + AxiAddrW'(burst_slot_q))
  `LGN_PROP(p_burst_unread, !aw_fire || distance(burst_slot_q) >= distance(status_o.write_ptr))
  `LGN_PROP(p_take_one_burst, !take_o || !burst_due_q || aw_fire)

  // The write pointer moves only on an OKAY response, past the record answered
  `LGN_PROP(p_write_ptr, status_o.write_ptr == write_ptr_q || cleared_q ||
                         (moved_q && write_ptr_q == answered_q &&
                          status_o.write_ptr == next_slot(write_ptr_q)))

endmodule

`ifndef FORMAL
bind lgn_dma_ring lgn_dma_ring_props u_dma_ring_props (.*);
`endif
