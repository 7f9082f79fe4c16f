// Epoch dump FIFOs and arbiter. Each bank pushes its dumps into its own
// eight-entry FIFO, and a round-robin arbiter moves one dump at a time into
// the output register towards tracking. After a transfer the register holds
// for three more cycles, so the record builder can read the dump over four
// cycles and tracking sees at most one dump every four cycles.
`include "lgn_assert.svh"

module lgn_dump_arb
  import lgn_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    parameter int unsigned NumBanks = (NumChannels + SlotsPerBank - 1) / SlotsPerBank,
    parameter int unsigned FifoDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Bank dumps
    input logic        [NumBanks-1:0] dump_valid_i,
    input epoch_dump_t [NumBanks-1:0] dump_i,

    // Tracking stream
    output logic        dump_valid_o,
    output epoch_dump_t dump_o,
    input  logic        dump_ready_i,

    output logic rec_valid_o,
    output logic overflow_o
);

  localparam int unsigned DumpW = $bits(epoch_dump_t);
  localparam int unsigned BankIdxW = (NumBanks > 1) ? $clog2(NumBanks) : 1;
  localparam int unsigned HoldCycles = 3;
  localparam int unsigned PendingW = 16;

  // Bank FIFOs. Each FIFO is built from slices of at most 4,096 bits,
  // because synthesis refuses larger inferred arrays. The slices share push
  // and pop, so they move in step and slice 0 gives the status.
  localparam int unsigned SliceMaxW = 4096 / FifoDepth;
  localparam int unsigned NumSlices = (DumpW + SliceMaxW - 1) / SliceMaxW;
  localparam int unsigned SliceW = (DumpW + NumSlices - 1) / NumSlices;
  localparam int unsigned CountW = $clog2(FifoDepth + 1);

  logic [NumBanks-1:0] fifo_empty, fifo_full, fifo_pop, fifo_overflow;
  epoch_dump_t [NumBanks-1:0] fifo_head;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_fifo
    logic [NumSlices*SliceW-1:0] push_wide;
    // Equal slices can round the dump up by a bit that is never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NumSlices*SliceW-1:0] head_wide;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NumSlices-1:0] empty, full, overflow;
    logic [NumSlices*CountW-1:0] count;

    assign push_wide = (NumSlices * SliceW)'(dump_i[bank]);

    for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
      lgn_fifo #(
          .Width(SliceW),
          .Depth(FifoDepth)
      ) u_fifo (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .push_i    (dump_valid_i[bank]),
          .data_i    (push_wide[slice*SliceW+:SliceW]),
          .pop_i     (fifo_pop[bank]),
          .data_o    (head_wide[slice*SliceW+:SliceW]),
          .empty_o   (empty[slice]),
          .full_o    (full[slice]),
          .overflow_o(overflow[slice]),
          .count_o   (count[slice*CountW+:CountW])
      );
    end

    assign fifo_empty[bank] = empty[0];
    assign fifo_full[bank] = full[0];
    assign fifo_overflow[bank] = overflow[0];
    assign fifo_head[bank] = epoch_dump_t'(head_wide[DumpW-1:0]);

    `LGN_ASSERT(a_counts_in_step, count == {NumSlices{count[CountW-1:0]}})
    `LGN_ASSERT(a_flags_in_step,
                {empty, full, overflow} == {{NumSlices{empty[0]}},
                                 {NumSlices{full[0]}}, {NumSlices{overflow[0]}}})
    `LGN_ASSERT(a_overflow_full, fifo_overflow[bank] |-> fifo_full[bank])
    `LGN_COVER(c_fifo_full, 32'(count[CountW-1:0]) == FifoDepth)
  end

  // Output register and hold-off
  logic valid_q, load;
  logic [1:0] hold_q;
  epoch_dump_t dump_q;
  logic transfer;

  assign transfer = valid_q && dump_ready_i;
  assign load = !valid_q && (hold_q == '0) && !(&fifo_empty);

  // Round robin over non-empty FIFOs, starting after the last bank served
  logic [BankIdxW-1:0] last_q, pick;

  logic pick_found;

  always_comb begin
    pick = '0;
    pick_found = 1'b0;
    for (int unsigned step = 1; step <= NumBanks; step++) begin
      logic [BankIdxW-1:0] bank;
      bank = BankIdxW'((32'(last_q) + step) % NumBanks);
      if (!pick_found && !fifo_empty[bank]) begin
        pick = bank;
        pick_found = 1'b1;
      end
    end
  end

  always_comb begin
    fifo_pop = '0;
    if (load) fifo_pop[pick] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      hold_q  <= '0;
      last_q  <= BankIdxW'(NumBanks - 1);
    end else begin
      if (transfer) begin
        valid_q <= 1'b0;
        hold_q  <= 2'(HoldCycles - 1);
      end else if (load) begin
        valid_q <= 1'b1;
        last_q  <= pick;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
    end
  end

  // A view of the FIFO heads with a power-of-two number of entries, zero past
  // the last bank, so that no bank index reads past the end
  epoch_dump_t [2**BankIdxW-1:0] head_view;

  always_comb begin
    head_view = '0;
    head_view[NumBanks-1:0] = fifo_head;
  end

  always_ff @(posedge clk_i) begin
    if (load) dump_q <= head_view[pick];
  end

  assign dump_valid_o = valid_q;
  assign dump_o = dump_q;

  // The dump carries its channel's record enable
  assign rec_valid_o = transfer && dump_q.record_en;

  // Overflow pulses, one per dropped dump. Drops of several banks in one
  // cycle are reported in successive cycles. The backlog saturates like the
  // 16-bit counter that takes the pulses, so counts stay exact up to there.
  logic [PendingW-1:0] pending_q, pending;
  logic [PendingW:0] pending_sum;
  logic [BankIdxW:0] drops;
  logic overflow_q;

  always_comb begin
    drops = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      drops += (BankIdxW + 1)'(fifo_overflow[bank]);
    end
    pending_sum = (PendingW + 1)'(pending_q) + (PendingW + 1)'(drops);
    pending = pending_sum[PendingW] ? '1 : pending_sum[PendingW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= (pending != '0);
      if (pending != '0) pending_q <= pending - 1'b1;
    end
  end

  assign overflow_o = overflow_q;

  // Assertions
  `LGN_ASSERT_STABLE(a_out_stable, dump_valid_o, dump_ready_i, dump_o)
  `LGN_ASSERT(a_hold_after_transfer, transfer |=> !dump_valid_o && hold_q == 2'(HoldCycles - 1))
  `LGN_ASSERT(a_hold_blocks_load, hold_q != '0 |-> !load)
  `LGN_ASSERT(a_out_only_on_load, !load |=> $stable(dump_o))
  `LGN_ASSERT(a_load_from_full, load |-> pick_found && !fifo_empty[pick])
  `LGN_ASSERT_KNOWN(a_ctrl_known, {dump_valid_i, dump_ready_i, valid_q})
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_assert
    `LGN_ASSERT(a_bank_channel,
                dump_valid_i[bank] |-> dump_i[bank].chan[ChanW-1:3] == BankW'(unsigned'(bank)))
  end
  `LGN_COVER(c_overflow, |fifo_overflow)
  `LGN_COVER(c_two_drops, $countones(fifo_overflow) > 1)

endmodule
