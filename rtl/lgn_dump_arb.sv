// Epoch dump FIFOs and arbiter. Each bank pushes its dumps into its own
// eight-entry FIFO, kept in register file macros, and a round-robin arbiter
// moves one dump at a time into the output register towards tracking. After
// a transfer the register holds for three more cycles, so the record builder
// can read the dump over four cycles and tracking sees at most one dump
// every four cycles.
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

  // Bank FIFOs
  localparam int unsigned CountW = $clog2(FifoDepth + 1);

  logic [NumBanks-1:0] fifo_empty, fifo_full, fifo_pop, fifo_overflow, fifo_filled_d;
  epoch_dump_t [NumBanks-1:0] fifo_head;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_fifo
    logic [DumpW-1:0] head;
    logic [CountW-1:0] count;

    lgn_fifo_ram #(
        .Width(DumpW),
        .Depth(FifoDepth)
    ) u_fifo (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .push_i    (dump_valid_i[bank]),
        .data_i    (dump_i[bank]),
        .pop_i     (fifo_pop[bank]),
        .data_o    (head),
        .empty_o   (fifo_empty[bank]),
        .full_o    (fifo_full[bank]),
        .overflow_o(fifo_overflow[bank]),
        .count_o   (count)
    );

    assign fifo_head[bank] = epoch_dump_t'(head);
    assign fifo_filled_d[bank] = dump_valid_i[bank] || (count > CountW'(1'b1)) ||
                                 (count == CountW'(1'b1) && !fifo_pop[bank]);

    `LGN_ASSERT(a_overflow_full, fifo_overflow[bank] |-> fifo_full[bank])
    `LGN_COVER(c_fifo_full, 32'(count) == FifoDepth)
  end

  // Output register and hold-off
  logic valid_q, load;
  logic [1:0] hold_q;
  epoch_dump_t dump_q;
  logic transfer;
  logic [BankIdxW-1:0] last_q, pick_q;
  logic any_q;

  assign transfer = valid_q && dump_ready_i;
  assign load = !valid_q && (hold_q == '0) && any_q;

  always_comb begin
    fifo_pop = '0;
    if (load) fifo_pop[pick_q] = 1'b1;
  end

  // Round robin over the FIFOs that are not empty, starting after the bank
  // loaded last. We pick a cycle ahead, from the state that the FIFOs and
  // the last bank will have in the next cycle, so that the pop is a register
  // away from the read ports of the register files.
  logic [BankIdxW-1:0] last_d, pick_d;
  logic any_d;

  assign last_d = load ? pick_q : last_q;

  always_comb begin
    pick_d = '0;
    any_d  = 1'b0;
    for (int unsigned step = 1; step <= NumBanks; step++) begin
      logic [BankIdxW-1:0] bank;
      bank = BankIdxW'((32'(last_d) + step) % NumBanks);
      if (!any_d && fifo_filled_d[bank]) begin
        pick_d = bank;
        any_d  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
      any_q  <= 1'b0;
    end else begin
      pick_q <= pick_d;
      any_q  <= any_d;
    end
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
        last_q  <= pick_q;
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
    if (load) dump_q <= head_view[pick_q];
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
  `LGN_ASSERT(a_load_from_full, load |-> !fifo_empty[pick_q])

  // The pick made ahead is the round robin over the FIFOs as they stand
`ifndef SYNTHESIS
  logic [BankIdxW-1:0] pick_now;
  logic any_now;

  always_comb begin
    pick_now = '0;
    any_now  = 1'b0;
    for (int unsigned step = 1; step <= NumBanks; step++) begin
      logic [BankIdxW-1:0] bank;
      bank = BankIdxW'((32'(last_q) + step) % NumBanks);
      if (!any_now && !fifo_empty[bank]) begin
        pick_now = bank;
        any_now  = 1'b1;
      end
    end
  end

  `LGN_ASSERT(a_pick_ahead, any_q == any_now && (!any_q || pick_q == pick_now))
`endif
  `LGN_ASSERT_KNOWN(a_ctrl_known, {dump_valid_i, dump_ready_i, valid_q})
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_assert
    `LGN_ASSERT(a_bank_channel,
                dump_valid_i[bank] |-> dump_i[bank].chan[ChanW-1:3] == BankW'(unsigned'(bank)))
  end
  `LGN_COVER(c_overflow, |fifo_overflow)
  `LGN_COVER(c_two_drops, $countones(fifo_overflow) > 1)

endmodule
