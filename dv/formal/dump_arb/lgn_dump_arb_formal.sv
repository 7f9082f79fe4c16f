// Formal harness of lgn_dump_arb
module lgn_dump_arb_formal
  import lgn_pkg::*;
#(
    parameter int unsigned NumChannels = 16,
    parameter int unsigned FifoDepth = 2,
    parameter int unsigned Group = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumChannels/SlotsPerBank-1:0] dump_valid_i,
    input epoch_dump_t [NumChannels/SlotsPerBank-1:0] dump_i,
    input logic dump_ready_i,
    input logic mark_i,
    input logic [BankW-1:0] mark_bank_i
);

  localparam int unsigned NumBanks = NumChannels / SlotsPerBank;
  localparam int unsigned LevelW = $clog2(FifoDepth + 1);
  localparam int unsigned HoldCycles = 3;
  // Longest wait of a bank with data for its next load, in cycles in which
  // tracking does not hold off a dump
  localparam int unsigned MaxWait = NumBanks * (HoldCycles + 2);

  logic dump_valid, rec_valid, overflow;
  epoch_dump_t dump;

  lgn_dump_arb #(
      .NumChannels(NumChannels),
      .FifoDepth  (FifoDepth)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dump_valid_i(dump_valid_i),
      .dump_i      (dump_i),
      .dump_valid_o(dump_valid),
      .dump_o      (dump),
      .dump_ready_i(dump_ready_i),
      .rec_valid_o (rec_valid),
      .overflow_o  (overflow)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // Every bank pushes dumps of its own channels. The dump fields other than
  // the bank bits of the channel, the record enable and one epoch bit are held
  // at zero to keep the proof small. The bank FIFOs and the output register
  // copy the dump whole, and the FIFO proof covers the copy at full width. One
  // free bit is enough for the order, because the tracked dump can take the
  // value that differs from any dump served in its place.
  epoch_dump_t payload_mask;
  always_comb begin
    payload_mask = '0;
    payload_mask.chan[ChanW-1:3] = '1;
    payload_mask.record_en = (Group == 0);
    payload_mask.epoch[0] = (Group == 1);
  end

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      assume (dump_i[bank].chan[ChanW-1:3] == BankW'(bank));
      assume ((dump_i[bank] & ~payload_mask) == '0);
    end
    assume (32'(mark_bank_i) < NumBanks);
  end

  // A load shows as a rising dump_valid_o and names its bank in the channel.
  // The bank levels run one cycle behind, because whether a push into a full
  // bank was taken depends on the load of the same cycle.
  logic valid_q, load;
  logic [BankW-1:0] load_bank;
  logic [NumBanks-1:0] push_q, popped, taken, dropped;
  logic [NumBanks-1:0][LevelW-1:0] level_q;

  assign load = dump_valid && !valid_q;
  assign load_bank = dump.chan[ChanW-1:3];

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      popped[bank] = load && load_bank == BankW'(bank);
      taken[bank] = push_q[bank] && (level_q[bank] != LevelW'(FifoDepth) || popped[bank]);
      dropped[bank] = push_q[bank] && !taken[bank];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      push_q <= '0;
      level_q <= '0;
    end else begin
      valid_q <= dump_valid;
      push_q <= dump_valid_i;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        level_q[bank] <= level_q[bank] + LevelW'(taken[bank]) - LevelW'(popped[bank]);
      end
    end
  end

  // One tracked dump
  logic candidate_q, tracked_q, done_q;
  logic [BankW-1:0] tracked_bank_q;
  epoch_dump_t tracked_dump_q;
  logic [LevelW-1:0] ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= 1'b0;
      tracked_q <= 1'b0;
      done_q <= 1'b0;
      tracked_bank_q <= '0;
      tracked_dump_q <= '0;
      ahead_q <= '0;
    end else if (!tracked_q && !done_q) begin
      candidate_q <= 1'b0;
      if (candidate_q && taken[tracked_bank_q]) begin
        tracked_q <= 1'b1;
        ahead_q <= level_q[tracked_bank_q] - LevelW'(popped[tracked_bank_q]);
      end else if (mark_i && dump_valid_i[mark_bank_i]) begin
        candidate_q <= 1'b1;
        tracked_bank_q <= mark_bank_i;
        tracked_dump_q <= dump_i[mark_bank_i];
      end
    end else if (tracked_q && popped[tracked_bank_q]) begin
      if (ahead_q == '0) begin
        tracked_q <= 1'b0;
        done_q <= 1'b1;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Drops not yet reported, saturating like the backlog. The levels run one
  // cycle behind, so a drop shows here in the cycle of its overflow pulse.
  logic [15:0] backlog_q;
  logic [16:0] backlog_sum;
  logic [15:0] backlog;

  always_comb begin
    backlog_sum = 17'(backlog_q);
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      backlog_sum += 17'(dropped[bank]);
    end
    backlog = backlog_sum[16] ? '1 : backlog_sum[15:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) backlog_q <= '0;
    else backlog_q <= backlog - 16'(overflow);
  end

  // Waiting time of each bank with data
  logic stalled;
  assign stalled = dump_valid && !dump_ready_i;

  logic [NumBanks-1:0][$clog2(MaxWait + 2)-1:0] wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (popped[bank] || level_q[bank] == '0) wait_q[bank] <= '0;
        else if (!stalled && wait_q[bank] <= MaxWait) wait_q[bank] <= wait_q[bank] + 1'b1;
      end
    end
  end

  // Properties, in three groups that are proved one at a time: 0 for the
  // control and progress, 1 for the order of the dumps, 2 for the overflow pulses
  if (Group == 0) begin : g_control
    always_comb begin
      if (rst_ni && !init_q) begin
        p_load_bank: assert (!load || 32'(load_bank) < NumBanks);
        p_no_pop_empty: assert (!load || level_q[load_bank] != '0);
        p_ahead: assert (!tracked_q || ahead_q < level_q[tracked_bank_q]);
        p_rec_valid: assert (rec_valid == (dump_valid && dump_ready_i && dump.record_en));
      end
    end

    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_progress
      always_comb if (rst_ni && !init_q) p_progress: assert (wait_q[bank] <= MaxWait);
    end
  end

  if (Group == 1) begin : g_order
    always_comb begin
      if (rst_ni && !init_q) begin
        p_order: assert (!(tracked_q && ahead_q == '0 && popped[tracked_bank_q]) ||
                         dump == tracked_dump_q);
      end
    end
  end

  // The bank levels, loads and backlog lag the arbiter by one cycle. They are
  // stated against its own state as well, so that induction closes.
  if (Group != 0) begin : g_state
    logic [NumBanks-1:0][LevelW-1:0] count_q;
    logic [NumBanks-1:0] pop_q;
    logic [15:0] pending_q;
    logic run_q;

    always_ff @(posedge clk_i) pop_q <= u_dut.fifo_pop;

    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_count
      always_ff @(posedge clk_i) count_q[bank] <= u_dut.g_fifo[bank].u_fifo.count_q;

      always_comb begin
        if (rst_ni && !init_q) begin
          p_fifo_count: assert (u_dut.g_fifo[bank].u_fifo.count_q <= LevelW'(FifoDepth));
          p_fifo_pointers: assert (32'(u_dut.g_fifo[bank].u_fifo.wr_ptr_q) ==
              (32'(u_dut.g_fifo[bank].u_fifo.rd_ptr_q) +
               32'(u_dut.g_fifo[bank].u_fifo.count_q)) % FifoDepth);
        end
      end

      // A pushed dump waits a cycle in the stage register before its RAM
      // write, so a slot's content is the stage while that write is pending
      epoch_dump_t [FifoDepth-1:0] stored;
      for (genvar slot = 0; slot < FifoDepth; slot++) begin : g_stored
        assign stored[slot] = (u_dut.g_fifo[bank].u_fifo.write_q &&
                               32'(u_dut.g_fifo[bank].u_fifo.write_addr_q) == slot) ?
            epoch_dump_t'(u_dut.g_fifo[bank].u_fifo.stage_q) :
            epoch_dump_t'(u_dut.g_fifo[bank].u_fifo.u_ram.g_flops.mem_q[slot]);
      end

      // The pending write is the newest entry, and the head shown by the
      // stage, its copy or the read port is the entry at the read pointer
      always_comb begin
        if (rst_ni && !init_q) begin
          p_fifo_write: assert (!u_dut.g_fifo[bank].u_fifo.write_q ||
              (u_dut.g_fifo[bank].u_fifo.count_q != '0 &&
               (32'(u_dut.g_fifo[bank].u_fifo.write_addr_q) + 1) % FifoDepth ==
               32'(u_dut.g_fifo[bank].u_fifo.wr_ptr_q)));
          p_fifo_stage_head: assert (!u_dut.g_fifo[bank].u_fifo.stage_head_q ||
              (u_dut.g_fifo[bank].u_fifo.write_q && u_dut.g_fifo[bank].u_fifo.count_q == 1));
          p_fifo_stage_second: assert (!u_dut.g_fifo[bank].u_fifo.stage_second_q ||
              (u_dut.g_fifo[bank].u_fifo.write_q && u_dut.g_fifo[bank].u_fifo.count_q == 2));
          p_fifo_copy_head: assert (!u_dut.g_fifo[bank].u_fifo.copy_head_q ||
              (!u_dut.g_fifo[bank].u_fifo.stage_head_q && u_dut.g_fifo[bank].u_fifo.count_q != '0));
          p_fifo_head: assert (u_dut.g_fifo[bank].u_fifo.count_q == '0 ||
              epoch_dump_t'(u_dut.g_fifo[bank].u_fifo.data_o) ==
              stored[u_dut.g_fifo[bank].u_fifo.rd_ptr_q]);
        end
      end

      // Every dump held by a bank carries that bank in its channel
      for (genvar slot = 0; slot < FifoDepth; slot++) begin : g_slot
        logic held;
        epoch_dump_t entry;
        assign held = LevelW'((slot + FifoDepth - 32'(u_dut.g_fifo[bank].u_fifo.rd_ptr_q))
            % FifoDepth) < u_dut.g_fifo[bank].u_fifo.count_q;
        assign entry = stored[slot];
        always_comb if (rst_ni && !init_q) p_entry_bank: assert (!held || entry.chan[ChanW-1:3] == BankW'(bank));

        // The tracked dump sits ahead_q entries behind the head
        logic tracked_here;
        assign tracked_here = tracked_q && tracked_bank_q == BankW'(bank) &&
            (ahead_q != '0 || !popped[bank]) &&
            32'(slot) == (32'(u_dut.g_fifo[bank].u_fifo.rd_ptr_q) + 32'(ahead_q) -
                          32'(popped[bank])) % FifoDepth;
        always_comb if (rst_ni && !init_q) p_tracked_slot: assert (!tracked_here || entry == tracked_dump_q);
      end
    end
    always_ff @(posedge clk_i) pending_q <= u_dut.pending_q;
    always_ff @(posedge clk_i) run_q <= rst_ni;

    always_comb begin
      if (rst_ni && !init_q) begin
        if (Group == 2) p_overflow: assert (overflow == (backlog != '0));
        p_out_bank: assert (!u_dut.valid_q || load_bank == u_dut.last_q);
        p_tracked_bank: assert (32'(tracked_bank_q) < NumBanks && !(tracked_q && candidate_q));
        if (run_q) begin
          p_levels: assert (level_q == count_q);
          p_loads: assert (popped == pop_q);
          p_backlog: assert (backlog_q == pending_q);
          p_tracked_ahead: assert (!tracked_q || ahead_q < level_q[tracked_bank_q]);
        end
      end
    end
  end

endmodule
