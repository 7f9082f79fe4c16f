// Properties of lgn_dump_arb for simulation, the same as those of the formal harness
module lgn_dump_arb_sva
  import lgn_pkg::*;
#(
    parameter int unsigned NumBanks = 8,
    parameter int unsigned FifoDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumBanks-1:0] dump_valid_i,
    input epoch_dump_t [NumBanks-1:0] dump_i,
    input logic dump_valid_o,
    input epoch_dump_t dump_o,
    input logic dump_ready_i,
    input logic rec_valid_o,
    input logic overflow_o
);

  localparam int unsigned LevelW = $clog2(FifoDepth + 1);
  localparam int unsigned HoldCycles = 3;
  // Longest wait of a bank with data for its next load, in cycles in which
  // tracking does not hold off a dump
  localparam int unsigned MaxWait = NumBanks * (HoldCycles + 2);

  // Loads and bank levels, one cycle behind as in the formal harness
  logic valid_q, load;
  logic [BankW-1:0] load_bank;
  logic [NumBanks-1:0] push_q, popped, taken, dropped;
  logic [NumBanks-1:0][LevelW-1:0] level_q;

  assign load = dump_valid_o && !valid_q;
  assign load_bank = dump_o.chan[ChanW-1:3];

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
      valid_q <= dump_valid_o;
      push_q <= dump_valid_i;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        level_q[bank] <= level_q[bank] + LevelW'(taken[bank]) - LevelW'(popped[bank]);
      end
    end
  end

  // Tracked dump, the next one pushed by the next bank in turn whenever none
  // is tracked
  logic candidate_q, tracked_q;
  logic [BankW-1:0] next_bank_q, tracked_bank_q;
  epoch_dump_t tracked_dump_q;
  logic [LevelW-1:0] ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= 1'b0;
      tracked_q <= 1'b0;
      next_bank_q <= '0;
      tracked_bank_q <= '0;
      tracked_dump_q <= '0;
      ahead_q <= '0;
    end else if (!tracked_q) begin
      candidate_q <= 1'b0;
      if (candidate_q && taken[tracked_bank_q]) begin
        tracked_q <= 1'b1;
        ahead_q <= level_q[tracked_bank_q] - LevelW'(popped[tracked_bank_q]);
      end else if (dump_valid_i[next_bank_q]) begin
        candidate_q <= 1'b1;
        tracked_bank_q <= next_bank_q;
        tracked_dump_q <= dump_i[next_bank_q];
        next_bank_q <= BankW'((32'(next_bank_q) + 1) % NumBanks);
      end
    end else if (popped[tracked_bank_q]) begin
      if (ahead_q == '0) tracked_q <= 1'b0;
      else ahead_q <= ahead_q - 1'b1;
    end
  end

  // Drops not yet reported, saturating like the backlog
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
    else backlog_q <= backlog - 16'(overflow_o);
  end

  // Waiting time of each bank with data
  logic stalled;
  logic [NumBanks-1:0][$clog2(MaxWait + 2)-1:0] wait_q;

  assign stalled = dump_valid_o && !dump_ready_i;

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

  // Properties
  p_load_bank: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                load |-> 32'(load_bank) < NumBanks);
  p_no_pop_empty: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   load |-> level_q[load_bank] != '0);
  p_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            tracked_q && ahead_q == '0 && popped[tracked_bank_q] |->
                            dump_o == tracked_dump_q);
  p_ahead: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            tracked_q |-> ahead_q < level_q[tracked_bank_q]);
  p_overflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
                               overflow_o == (backlog != '0));
  p_rec_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                rec_valid_o == (dump_valid_o && dump_ready_i && dump_o.record_en));
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_progress
    p_progress: assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[bank] <= MaxWait);
  end

endmodule

bind lgn_dump_arb lgn_dump_arb_sva #(
    .NumBanks (NumBanks),
    .FifoDepth(FifoDepth)
) u_dump_arb_sva (.*);
