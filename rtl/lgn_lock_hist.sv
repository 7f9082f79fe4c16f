// Bit-sync histogram of a data component. Stage 6 counts a sign change of
// the consecutive product in the bin of the epoch count, and stage 10 takes
// the decision or, after bit sync, the watch from the largest bins.
`include "lgn_assert.svh"

module lgn_lock_hist
  import lgn_track_pkg::*;
  import lgn_lock_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    input logic [EpochStages-1:0] valid_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                  mode_i,
    input  logic                  consec_i,
    input  logic                  change_i,
    input  logic [BitPeriodW-1:0] count_i,
    input  logic [  OverlayW-1:0] overlay_i,
    output logic [  OverlayW-1:0] overlay_o,

    /* verilator lint_off UNUSEDSIGNAL */
    input chan_state_t            state_i,
    input lock_cfg_t              cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [    ScoreW-1:0]  top_i,
    input logic [    ScoreW-1:0]  lead_i,
    input logic [BitPeriodW-1:0]  index_i,
    output logic                  declare_o,
    output logic                  clear_o
);

  // Stage 6: the full flags of every bin come from the row alone, so the
  // late epoch count only selects among them. The histogram is kept after
  // bit sync for the watch.
  logic hit6;

  assign hit6 = mode_i && consec_i && change_i;

  always_comb begin
    logic [HistW-1:0] bin_count[HistBins];
    logic [HistBins-1:0] bin_full, bin_hit;
    logic [BitPeriodW-1:0] bin;
    for (int unsigned b = 0; b < HistBins; b++) begin
      bin_count[b] = overlay_i[b*HistW+:HistW];
      bin_full[b] = bin_count[b] == '1;
    end
    bin = (count_i < BitPeriodW'(HistBins)) ? count_i : '0;
    bin_hit = HistBins'(1'b1) << bin;
    if (hit6) begin
      for (int unsigned b = 0; b < HistBins; b++) begin
        bin_count[b] = ((|(bin_full & bin_hit)) ? bin_count[b] >> 1 : bin_count[b]) +
                       HistW'(bin_hit[b]);
      end
    end
    overlay_o = overlay_i;
    if (mode_i) begin
      overlay_o = '0;
      for (int unsigned b = 0; b < HistBins; b++) overlay_o[b*HistW+:HistW] = bin_count[b];
    end
  end

  // Stages 7 to 9 wait for the peak of the bins
  logic hit7_q, hit8_q, hit9_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[5]) hit7_q <= hit6;
    if (valid_i[6]) hit8_q <= hit7_q;
    if (valid_i[7]) hit9_q <= hit8_q;
  end

  // Stage 10: decision and watch
  always_ff @(posedge clk_i) begin
    if (valid_i[8]) begin
      declare_o <= hit9_q && !state_i.bit_sync && top_i[ScoreW-1] &&
                   (top_i[ScoreW-2:0] >= (ScoreW - 1)'(cfg_i.bit_count)) &&
                   (lead_i >= ScoreW'(cfg_i.bit_margin));
      clear_o <= hit9_q && state_i.bit_sync && (index_i != state_i.bit_phase) &&
                 (lead_i >= ScoreW'(cfg_i.bit_watch));
    end
  end

  // Assertions
  `LGN_ASSERT(a_bin_in_range, valid_i[5] && hit6 |-> count_i < BitPeriodW'(HistBins))

endmodule
