// Window sums of the C/N0 meter. Stage 5 finds the block end and the block
// that leaves the window, stage 6 picks the signal term and updates the sums,
// the blocks and the noise snapshot, and stages 7 and 8 turn the snapshot
// into the noise power of one prompt for the phase-lock detector.
`include "lgn_assert.svh"

module lgn_lock_window
  import lgn_track_pkg::*;
  import lgn_lock_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    input logic [EpochStages-1:0] valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [3:0]             cn0_shift_i,
    input logic [EpochLenW-1:0]   epoch_len_i,

    /* verilator lint_off UNUSEDSIGNAL */
    input cn0_sums_t              read_sums_i,
    input lock_item_t             item_i,
    input chan_state_t            state_i,
    input epoch_terms_t           terms_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input cn0_sums_t              sums_i,
    input logic                   consec_i,
    input logic                   settled_i,
    input logic                   last_chip_i,
    input logic [BitPeriodW-1:0]  count_i,
    output cn0_sums_t             sums_o,

    /* verilator lint_off UNUSEDSIGNAL */
    input cn0_sums_t              write_sums_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output noise_t                noise_o
);

  localparam int unsigned LeadW = $clog2(Cn0SumW);

  // Stage 5: the sums cover the last three to four blocks of 2^(a - 2)
  // epochs, so a step of C/N0 has left them 2^a epochs later, and every
  // epoch in them has the same weight
  logic [3:0] leak5, block5;
  logic block_end5;
  cn0_sum_t signal_drop6_q, noise_drop6_q;
  logic block_end6_q, first6_q;
  logic [3:0] block6_q;

  always_comb begin
    logic [4:0] shift;
    shift = {1'b0, cn0_shift_i} - {3'd0, epoch_len_i};
    leak5 = (shift[4] || shift == '0) ? 4'd1 : shift[3:0];
    block5 = (leak5 > 4'd2) ? leak5 - 4'd2 : 4'd0;
  end

  assign block_end5 = (read_sums_i.block_count + Cn0BlockW'(1'b1)) == (Cn0BlockW'(1'b1) << block5);

  always_ff @(posedge clk_i) begin
    if (valid_i[4]) begin
      block_end6_q <= block_end5;
      if (block_end5) begin
        signal_drop6_q <= read_sums_i.signal_block[Cn0Blocks-1];
        noise_drop6_q <= read_sums_i.noise_block[Cn0Blocks-1];
      end else begin
        signal_drop6_q <= '0;
        noise_drop6_q <= '0;
      end
      first6_q <= (read_sums_i.count >> block5) == '0;
      block6_q <= block5;
    end
  end

  // Stage 6: signal term
  logic signed [Cn0TermW-1:0] signal_term;

  always_comb begin
    logic use_cons, edge_pair, chip_change;
    logic signed [Cn0TermW-1:0] cons_wiped;
    chip_change = item_i.sec_chip ^ last_chip_i;
    cons_wiped = ((item_i.sec_len >= PeriodW'(2'd2)) && chip_change) ? terms_i.cons_neg : terms_i.cons;
    edge_pair = !item_i.pilot && state_i.bit_sync && (count_i == state_i.bit_phase);
    use_cons = consec_i && ((item_i.sec_len < PeriodW'(2'd2)) || settled_i) &&
               (item_i.pilot || item_i.period >= BitPeriodW'(2'd2)) && !edge_pair;
    if (use_cons) signal_term = cons_wiped;
    else if (state_i.phase_lock) signal_term = terms_i.inphase;
    else signal_term = terms_i.half;
  end

  // Sums, blocks and the noise snapshot at whole powers of two of the
  // sum's weight
  always_comb begin
    logic [3:0] count_log;
    sums_o = sums_i;
    sums_o.signal = sums_i.signal + Cn0SumW'(signal_term) - signal_drop6_q;
    sums_o.noise = sums_i.noise + Cn0SumW'(terms_i.noise) - noise_drop6_q;
    sums_o.signal_block[0] = sums_i.signal_block[0] + Cn0SumW'(signal_term);
    sums_o.noise_block[0] = sums_i.noise_block[0] + Cn0SumW'(terms_i.noise);
    sums_o.block_count = sums_i.block_count + Cn0BlockW'(1'b1);
    if (block_end6_q) begin
      for (int unsigned b = Cn0Blocks - 1; b > 0; b--) begin
        sums_o.signal_block[b] = sums_o.signal_block[b-1];
        sums_o.noise_block[b] = sums_o.noise_block[b-1];
      end
      sums_o.signal_block[0] = '0;
      sums_o.noise_block[0] = '0;
      sums_o.block_count = '0;
    end
    sums_o.count = (sums_i.count == '1) ? sums_i.count : sums_i.count + 12'd1;

    count_log = '0;
    for (int unsigned b = 0; b < 12; b++) if (sums_o.count[b]) count_log = 4'(b);
    if (!first6_q && block_end6_q) begin
      sums_o.noise_snap = sums_o.noise_block[1];
      sums_o.snap_shift = block6_q;
    end else if (first6_q && (sums_o.count & (sums_o.count - 12'd1)) == '0) begin
      sums_o.noise_snap = sums_o.noise;
      sums_o.snap_shift = count_log;
    end
  end

  // Noise power of one prompt. The sum holds terms scaled by 1/1024, so
  // E|n|^2 = snap 2^(10 - shift).
  logic [Cn0SumW-1:0] snap8_q;
  logic [LeadW-1:0] lead8_q;
  logic [3:0] snap_shift8_q;
  noise_t noise9_q;
  noise_t noise_q[10:EpochStages-1];

  always_ff @(posedge clk_i) begin
    if (valid_i[6]) begin
      logic [LeadW-1:0] lead;
      lead = '0;
      for (int unsigned b = 0; b < Cn0SumW; b++) if (write_sums_i.noise_snap[b]) lead = LeadW'(b);
      snap8_q <= write_sums_i.noise_snap[Cn0SumW-1] ? '0 : unsigned'(write_sums_i.noise_snap);
      lead8_q <= lead;
      snap_shift8_q <= write_sums_i.snap_shift;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk_i) begin
    if (valid_i[7]) begin
      logic [LeadW:0] top, floor;
      logic [Cn0SumW-1:0] mant;
      top = {1'b0, lead8_q} + (LeadW + 1)'(4'd10);
      floor = (LeadW + 1)'(NoiseMantW - 1) + {{(LeadW - 3) {1'b0}}, snap_shift8_q};
      if (top < floor) mant = snap8_q << (10 - snap_shift8_q);
      else if (lead8_q >= LeadW'(NoiseMantW - 1)) mant = snap8_q >> (lead8_q - LeadW'(NoiseMantW - 1));
      else mant = snap8_q << (LeadW'(NoiseMantW - 1) - lead8_q);
      noise9_q <= '{mant: NoiseMantW'(mant), expo: (top < floor) ? '0 : NoiseExpW'(top - floor)};
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    noise_q[10] <= noise9_q;
    for (int unsigned s = 11; s < EpochStages; s++) noise_q[s] <= noise_q[s-1];
  end

  assign noise_o = noise_q[EpochStages-1];

  // Assertions
  `LGN_ASSERT(a_snap_shift, valid_i[5] |-> sums_o.snap_shift <= 4'd13)

endmodule
