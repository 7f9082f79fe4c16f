`include "lgn_assert.svh"

// Twelve saturating complex accumulators for each of the eight channels of a bank, and the
// dump register. The write-back stage of a pass adds the wiped sample with each tap's sign,
// and on an epoch crossing it sends the sums as the dump and clears the accumulators.
module lgn_corr_acc
  import lgn_pkg::*;
  import lgn_bank_pkg::*;
#(
    parameter int unsigned BankIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Start of a channel
    input logic             clear_i,
    input logic [SlotW-1:0] clear_slot_i,

    // Write-back of a pass
    input logic                        commit_i,
    input logic          [  SlotW-1:0] slot_i,
    input logic                        cross_i,
    input tap_sign_t     [NumTaps-1:0] tap_sign_i,
    input logic signed   [ WipedW-1:0] wiped_i_i,
    input logic signed   [ WipedW-1:0] wiped_q_i,
    input gen_t                        gen_i,
    input sample_index_t               index_i,
    input logic          [ EpochW-1:0] epoch_i,
    input logic                        partial_i,
    input logic                        record_en_i,
    input comp_dump_t    [        1:0] sec_i,
    input logic                        aid_on_i,
    input logic signed   [AidFreqW-1:0] aid_freq_i,
    input logic signed   [AidRateW-1:0] aid_rate_i,

    output logic        dump_valid_o,
    output epoch_dump_t dump_o
);

  localparam int unsigned Slots = SlotsPerBank;
  localparam logic signed [AccW:0] AccMax = (AccW + 1)'(2 ** (AccW - 1) - 1);
  localparam logic signed [AccW:0] AccMin = -(AccW + 1)'(2 ** (AccW - 1));

  function automatic logic signed [AccW-1:0] sat_add(logic signed [AccW-1:0] acc,
                                                     logic signed [WipedW-1:0] value);
    logic signed [AccW:0] sum;
    sum = (AccW + 1)'(acc) + (AccW + 1)'(value);
    if (sum > AccMax) return $signed(AccMax[AccW-1:0]);
    if (sum < AccMin) return $signed(AccMin[AccW-1:0]);
    return $signed(sum[AccW-1:0]);
  endfunction

  function automatic logic signed [WipedW-1:0] signed_value(tap_sign_t sign,
                                                            logic signed [WipedW-1:0] value);
    if (!sign.on) return '0;
    return sign.negate ? -value : value;
  endfunction

  cplx_acc_t [Slots-1:0][NumTaps-1:0] acc_q;
  cplx_acc_t [NumTaps-1:0] acc_sum;

  always_comb begin
    for (int unsigned t = 0; t < NumTaps; t++) begin
      acc_sum[t].i = sat_add(acc_q[slot_i][t].i, signed_value(tap_sign_i[t], wiped_i_i));
      acc_sum[t].q = sat_add(acc_q[slot_i][t].q, signed_value(tap_sign_i[t], wiped_q_i));
    end
  end

  // A start clears the channel. A pass of that channel in the same cycle is killed.
  always_ff @(posedge clk_i) begin
    if (commit_i) begin
      if (cross_i) acc_q[slot_i] <= '0;
      else acc_q[slot_i] <= acc_sum;
    end
    if (clear_i) begin
      acc_q[clear_slot_i] <= '0;
    end
  end

  // Dump register
  logic dump_valid_q;
  epoch_dump_t dump_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_valid_q <= 1'b0;
    end else begin
      dump_valid_q <= commit_i && cross_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_i && cross_i) begin
      dump_q.chan <= {BankW'(BankIndex), slot_i};
      dump_q.gen <= gen_i;
      dump_q.index <= index_i;
      dump_q.epoch <= epoch_i;
      dump_q.partial <= partial_i;
      dump_q.record_en <= record_en_i;
      dump_q.data <= sec_i[0];
      dump_q.pilot <= sec_i[1];
      dump_q.aid_on <= aid_on_i;
      dump_q.aid_freq <= aid_freq_i;
      dump_q.aid_rate <= aid_rate_i;
      dump_q.acc <= acc_sum;
    end
  end

  assign dump_valid_o = dump_valid_q;
  assign dump_o = dump_q;

  // Checks
  `LGN_ASSERT_KNOWN(DumpValidKnownA, dump_valid_o)
  `LGN_ASSERT_NEVER(ClearDuringCommitA, clear_i && commit_i && clear_slot_i == slot_i)

endmodule
