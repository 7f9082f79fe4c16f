`include "lgn_assert.svh"

// Replica taps of one pass. The VE entry is formed from the code bits of the current chip,
// the entry one eighth ahead from the current or next chip, and the other taps are read
// from the stored entries behind the VE tap at the channel's spacings. It also gives the
// epoch-start markers of the two positions ahead of the prompt, which the step may pass.
module lgn_replica
  import lgn_pkg::*;
  import lgn_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,

    input replica_store_t                stored_i,
    input logic           [         1:0] cur_bit_i,
    input logic           [         1:0] next_bit_i,
    input logic           [         1:0] boc_i,
    input logic           [   ChipW-1:0] chip_i,
    input logic           [   ChipW-1:0] chip_next_i,
    input logic           [   ChipW-1:0] code_len_i,
    input logic           [         2:0] eighth_i,
    input logic           [SpacingW-1:0] early_spacing_i,
    input logic           [SpacingW-1:0] very_early_spacing_i,

    output replica_entry_t                   live_o,
    output replica_entry_t                   ahead_o,
    output replica_entry_t [TapsPerComp-1:0] tap_o,
    output logic           [            1:0] cross_epoch_o
);

  localparam int unsigned TapIndexW = 6;

  // Entries at the VE position and one eighth ahead of it
  logic ahead_late_half, ahead_in_next;
  logic [ChipW-1:0] half_len, chip_ahead;

  assign ahead_late_half = eighth_i[2] ^ (eighth_i[1] & eighth_i[0]);
  assign ahead_in_next = eighth_i == 3'd7;
  assign chip_ahead = ahead_in_next ? chip_next_i : chip_i;
  assign half_len = code_len_i >> 1;

  always_comb begin
    live_o.data = cur_bit_i[0] ^ (boc_i[0] & eighth_i[2]);
    live_o.pilot = cur_bit_i[1] ^ (boc_i[1] & eighth_i[2]);
    live_o.epoch_start = chip_i == '0 && eighth_i == '0;
    live_o.first_half = chip_i < half_len;

    ahead_o.data = (ahead_in_next ? next_bit_i[0] : cur_bit_i[0]) ^ (boc_i[0] & ahead_late_half);
    ahead_o.pilot = (ahead_in_next ? next_bit_i[1] : cur_bit_i[1]) ^ (boc_i[1] & ahead_late_half);
    ahead_o.epoch_start = ahead_in_next && chip_next_i == '0;
    ahead_o.first_half = chip_ahead < half_len;
  end

  // Taps: behind[0] is the live VE entry and behind[k] the stored entry k eighths back.
  // Indices past the oldest stored entry, from spacings out of range, read that entry.
  typedef replica_entry_t [2**TapIndexW-1:0] behind_t;
  replica_tap_t entries;
  behind_t behind;
  logic [TapIndexW-1:0] spacing_early, spacing_very;
  logic [TapsPerComp-1:0][TapIndexW-1:0] tap_index;
  logic [3:0] cross_index_one, cross_index_two;

  assign entries = replica_tap_t'({stored_i, live_o});
  assign behind = behind_t'({{(2 ** TapIndexW - ReplicaLen) {entries[ReplicaLen-1]}}, entries});
  assign spacing_early = TapIndexW'(early_spacing_i);
  assign spacing_very = TapIndexW'(very_early_spacing_i);
  assign tap_index[0] = '0;
  assign tap_index[1] = spacing_very - spacing_early;
  assign tap_index[2] = spacing_very;
  assign tap_index[3] = spacing_very + spacing_early;
  assign tap_index[4] = spacing_very << 1;
  assign cross_index_one = 4'(spacing_very - 1'b1);
  assign cross_index_two = 4'(spacing_very - TapIndexW'(2'd2));

  always_comb begin
    for (int unsigned t = 0; t < TapsPerComp; t++) begin
      tap_o[t] = behind[tap_index[t]];
    end
    cross_epoch_o[0] = behind[cross_index_one].epoch_start;
    cross_epoch_o[1] = (spacing_very >= TapIndexW'(2'd2)) ? behind[cross_index_two].epoch_start
                                                      : ahead_o.epoch_start;
  end

  // Checks
  `LGN_ASSERT(
      SpacingA,
      valid_i |-> early_spacing_i >= SpacingW'(1'b1)
                  && very_early_spacing_i >= early_spacing_i && very_early_spacing_i <= 5'd16)
  `LGN_ASSERT(CodeLenA, valid_i |-> code_len_i >= ChipW'(4'd8))
  `LGN_ASSERT_KNOWN(TapsKnownA, valid_i ? {live_o, ahead_o, tap_o, cross_epoch_o} : '0)

endmodule
