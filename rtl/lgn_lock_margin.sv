// Claim margin of the phase-lock detector, k sqrt(V) in the units of D_on,
// beside stages 0 to 8 of the interval pipeline. The factors of V are taken
// as base-2 logarithms with ten fractional bits, so the square root is a
// halving, and the sum turns back into a threshold in stage 8. Each
// channel's effective count n and its half logarithm sit in flops, written
// with the mode row, so the next interval of the channel reads them in
// stage 7 with the write of that cycle forwarded.
`include "lgn_assert.svh"

module lgn_lock_margin
  import lgn_track_pkg::*;
  import lgn_lock_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    parameter int unsigned NoiseW = 32,
    parameter int unsigned MarginW = 44,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage valids of the interval pipeline, bit s for stage s + 1
    input logic       issue_i,
    input logic [7:0] valid_i,

    // Stage 0: C/N0 of the channel and the interval's length
    input logic                 cn0_valid_i,
    input logic [Cn0W-1:0]      cn0_i,
    input logic [IntervalW-1:0] t_i,
    input logic [EpochLenW-1:0] epoch_len_i,

    // Stage 4: noise of the interval in the units of the squares
    input logic [NoiseW-1:0] noise_i,

    // Stage 7: channel of the interval
    input logic [AddrW-1:0] chan_i,

    // Row write of the interval pipeline, and starts and stops
    input logic             write_i,
    input logic [AddrW-1:0] write_chan_i,
    input logic             restart_i,
    input logic             clear_valid_i,
    input logic [AddrW-1:0] clear_chan_i,

    /* verilator lint_off UNUSEDSIGNAL */
    input lock_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Stage 9: the margin, saturated
    output logic [MarginW-1:0] margin_o
);

  localparam int unsigned F = MarginFracW;
  localparam int unsigned Entries = 2 ** MarginIndexW;
  localparam int unsigned LogW = F + 8;
  localparam int unsigned CountW = 24;
  localparam int unsigned CountFrac = 16;
  localparam int unsigned RootW = F + 3;
  localparam int unsigned FixW = 40;
  localparam int unsigned FixFrac = 12;
  localparam int unsigned ProductW = NoiseW + 8;
  localparam int unsigned NoisePosW = $clog2(ProductW);
  localparam int unsigned FixPosW = $clog2(FixW);
  localparam int unsigned CountPosW = $clog2(CountW);
  localparam int unsigned Slots = 2 ** AddrW;

  // log2(10) / 160 with 20 fractional bits, and -log2(4e-3) with 20
  localparam logic [14:0] Cn0ToLog2 = 15'd21771;
  localparam logic [23:0] MilliFour = 24'd8352730;

  typedef logic [F:0] log_table_t[Entries];
  typedef logic [15:0] exp_table_t[Entries];

  function automatic log_table_t make_log_table();
    log_table_t table_value;
    for (int unsigned i = 0; i < Entries; i++) table_value[i] = margin_log_entry(i);
    return table_value;
  endfunction

  function automatic exp_table_t make_exp_table();
    exp_table_t table_value;
    for (int unsigned i = 0; i < Entries; i++) table_value[i] = margin_exp_entry(i);
    return table_value;
  endfunction

  localparam log_table_t LogTable = make_log_table();
  localparam exp_table_t ExpTable = make_exp_table();

  // Table index of a value below its leading one
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MarginIndexW-1:0] below_lead(logic [63:0] value, logic [5:0] pos);
    logic [63:0] aligned;
    aligned = value << (6'd63 - pos);
    return aligned[62-:MarginIndexW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [5:0] lead_one(logic [63:0] value);
    logic [5:0] pos;
    pos = '0;
    for (int unsigned i = 0; i < 64; i++) if (value[i]) pos = 6'(i);
    return pos;
  endfunction

  // Stage 0: log2 of 4 c 10^-3, the C/N0 as a power ratio
  logic [25:20-MarginIndexW] ratio1_q;
  logic cn0_valid1_q;
  logic [IntervalW-1:0] t1_q, t2_q;
  logic [EpochLenW-1:0] epoch_len1_q, epoch_len2_q;

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      logic signed [25:0] ratio;
      ratio = signed'(26'(cn0_i) * 26'(Cn0ToLog2)) - signed'(26'(MilliFour));
      ratio1_q <= ratio[25:20-MarginIndexW];
      cn0_valid1_q <= cn0_valid_i;
      t1_q <= t_i;
      epoch_len1_q <= epoch_len_i;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 1: its power of two as a mantissa and an exponent
  logic [15:0] ratio_mant2_q;
  logic signed [5:0] ratio_exp2_q;
  logic cn0_valid2_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[0]) begin
      ratio_mant2_q <= ExpTable[ratio1_q[19-:MarginIndexW]];
      ratio_exp2_q <= signed'(ratio1_q[25:20]);
      cn0_valid2_q <= cn0_valid1_q;
      t2_q <= t1_q;
      epoch_len2_q <= epoch_len1_q;
    end
  end

  // Stage 2: times T, for 4 Sn / Nn = 4 c T 2^E 10^-3. The exponent is
  // biased by 11, its lowest value, so that stage 3 shifts one way only.
  localparam int unsigned TermW = 16 + IntervalW;
  localparam int unsigned ShiftW = 5;

  logic [TermW-1:0] term3_q;
  logic [ShiftW-1:0] term_shift3_q;
  logic cn0_valid3_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[1]) begin
      term3_q <= TermW'(ratio_mant2_q) * TermW'(t2_q);
      term_shift3_q <= ShiftW'(unsigned'(7'(ratio_exp2_q) + signed'(7'(epoch_len2_q)) + 7'sd8));
      cn0_valid3_q <= cn0_valid2_q;
    end
  end

  // Local copies of PLD_ON and PLD_SIGMA. They change only by a register
  // write, and the copies keep the register block's fanout out of the
  // product stages. They load every cycle, also in reset.
  logic [15:0] pld_on_q;
  logic [7:0] pld_sigma_q;

  always_ff @(posedge clk_i) begin
    pld_on_q <= cfg_i.pld_on;
    pld_sigma_q <= cfg_i.pld_sigma;
  end

  // Stage 3: 1 + 4 Sn / Nn with twelve fractional bits, and t_on^2
  logic [FixW-1:0] gain4_q;
  logic [MarginIndexW-1:0] on_square4_q;

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk_i) begin
    if (valid_i[2]) begin
      logic [TermW+23:0] term;
      logic [31:0] on_square;
      term = (TermW + 24)'(term3_q) << term_shift3_q;
      gain4_q <= (FixW'(1'b1) << FixFrac) + (cn0_valid3_q ? FixW'(term[TermW+23:11]) : '0);
      on_square = pld_on_q * pld_on_q;
      on_square4_q <= on_square[31-:MarginIndexW];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 4: leading one of that factor, and k Nn
  logic [FixW-1:0] gain5_q;
  logic [FixPosW-1:0] gain_pos5_q;
  logic [MarginIndexW-1:0] on_index5_q;
  logic [ProductW-1:0] noise5_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[3]) begin
      gain5_q <= gain4_q;
      gain_pos5_q <= lead_one(64'(gain4_q));
      on_index5_q <= on_square4_q;
      noise5_q <= ProductW'(pld_sigma_q) * ProductW'(noise_i);
    end
  end

  // Stage 5: log2 of (1 + 4 Sn / Nn) (1 + t_on^2), and the leading one of k Nn
  logic [LogW-1:0] gain_log6_q;
  logic [ProductW-1:0] noise6_q;
  logic [NoisePosW-1:0] noise_pos6_q;
  logic zero6_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[4]) begin
      gain_log6_q <= LogW'({gain_pos5_q - FixPosW'(FixFrac), F'(1'b0)}) +
                     LogW'(LogTable[below_lead(64'(gain5_q), gain_pos5_q)]) + LogW'(LogTable[on_index5_q]);
      noise6_q <= noise5_q;
      noise_pos6_q <= lead_one(64'(noise5_q));
      zero6_q <= noise5_q == '0;
    end
  end

  // Stage 6: log2 of k Nn, with k in sixteenths, plus half the factor's
  logic signed [LogW+1:0] partial7_q;
  logic zero7_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[5]) begin
      partial7_q <= signed'((LogW + 2)'({noise_pos6_q, F'(1'b0)})) +
                    signed'((LogW + 2)'(LogTable[below_lead(64'(noise6_q), noise_pos6_q)])) -
                    signed'((LogW + 2)'(4 << F)) + signed'((LogW + 2)'(gain_log6_q >> 1));
      zero7_q <= zero6_q;
    end
  end

  // Effective count n, with 16 fractional bits, for the next interval of each
  // channel, and half its log2
  logic [NumChannels-1:0][CountW-1:0] count_q;
  logic [NumChannels-1:0][RootW-1:0] root_q;
  logic [Slots-1:0][CountW-1:0] count_all;
  logic [Slots-1:0][RootW-1:0] root_all;
  logic [CountW-1:0] count_write;
  logic [RootW-1:0] root_write;
  logic forward;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      root_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (clear_valid_i && clear_chan_i == AddrW'(c)) begin
          count_q[c] <= CountW'(1) << CountFrac;
          root_q[c] <= '0;
        end else if (write_i && write_chan_i == AddrW'(c)) begin
          count_q[c] <= count_write;
          root_q[c] <= root_write;
        end
      end
    end
  end

  // Reads by channel number see 2^AddrW entries, zero past the last channel
  for (genvar c = 0; c < Slots; c++) begin : g_slot
    if (c < NumChannels) begin : g_channel
      assign count_all[c] = count_q[c];
      assign root_all[c] = root_q[c];
    end else begin : g_none
      assign count_all[c] = '0;
      assign root_all[c] = '0;
    end
  end

  // Stage 7: the channel's half log2 of n, and the next count
  logic [CountW-1:0] count7;
  logic [RootW-1:0] root7;
  logic signed [LogW+1:0] total8_q;
  logic zero8_q;
  logic [CountW-1:0] count8_q;

  assign forward = write_i && write_chan_i == chan_i;
  assign count7 = forward ? count_write : count_all[chan_i];
  assign root7 = forward ? root_write : root_all[chan_i];

  always_ff @(posedge clk_i) begin
    if (valid_i[6]) begin
      total8_q <= partial7_q + signed'((LogW + 2)'(root7));
      zero8_q <= zero7_q;
      count8_q <= count7;
    end
  end

  // Stage 8: the margin, and n (1 - 2^-b)^2 + 1 for the next interval
  logic [MarginW-1:0] margin9_q;
  logic [CountW-1:0] count9_q;

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk_i) begin
    if (valid_i[7]) begin
      logic signed [LogW+1:0] whole;
      logic [16+MarginW:0] wide;
      whole = total8_q >>> F;
      wide = (17 + MarginW)'(ExpTable[total8_q[F-1-:MarginIndexW]]) << whole[5:0];
      if (zero8_q || whole < 0) margin9_q <= '0;
      else if (whole >= signed'((LogW + 2)'(MarginW)) || wide[16+MarginW-:2] != '0) margin9_q <= '1;
      else margin9_q <= wide[14+MarginW:15];
      count9_q <= count8_q - (count8_q >> (cfg_i.pld_shift - 4'd1)) + (count8_q >> {cfg_i.pld_shift, 1'b0}) +
                  (CountW'(1'b1) << CountFrac);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign margin_o = margin9_q;

  // Stages 9 and 10: half log2 of the next count, written with the row
  logic [CountW-1:0] count10_q, count11_q;
  logic [CountPosW-1:0] count_pos10_q;
  logic [RootW-1:0] root11_q;

  always_ff @(posedge clk_i) begin
    count10_q <= count9_q;
    count_pos10_q <= CountPosW'(lead_one(64'(count9_q)));
    count11_q <= count10_q;
    root11_q <= RootW'(({count_pos10_q - CountPosW'(CountFrac), F'(1'b0)} +
                        (CountPosW + F)'(LogTable[below_lead(64'(count10_q), 6'(count_pos10_q))])) >> 1);
  end

  assign count_write = restart_i ? CountW'(1) << CountFrac : count11_q;
  assign root_write = restart_i ? '0 : root11_q;

endmodule
