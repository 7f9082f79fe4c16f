// C/N0 in 1/16 dB-Hz from the leaky signal and noise sums, over six cycles:
// signs, leading ones, table logarithms, their difference, the dB scale
// and the offsets with rounding and clamping.
`include "lgn_assert.svh"

module lgn_lock_cn0
  import lgn_track_pkg::*;
  import lgn_lock_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        valid_i,
    input logic signed [  Cn0SumW-1:0] signal_i,
    input logic signed [  Cn0SumW-1:0] noise_i,
    input logic        [EpochLenW-1:0] epoch_len_i,
    input logic        [     Cn0W-1:0] bias_i,

    output logic            valid_o,
    output logic [Cn0W-1:0] cn0_o
);

  localparam int unsigned MagW = Cn0SumW;
  localparam int unsigned PosW = $clog2(MagW);
  localparam int unsigned LogW = PosW + LogFracW + 1;
  localparam int unsigned DiffW = LogW + 1;
  localparam int unsigned ScaleW = 15;
  localparam int unsigned ProdW = DiffW + ScaleW;
  localparam int unsigned TotalW = ProdW - 16 + 2;

  // 160 log10(2) / 256 in 2^-16, the dB-Hz scale of a 1/256 log2 step
  localparam logic [ScaleW-1:0] DbScale = ScaleW'(14'd12330);
  localparam int unsigned Cn0Max = 2 ** Cn0W - 1;

  typedef logic [LogFracW:0] log_table_t[2**LogIndexW];

  function automatic log_table_t make_table();
    log_table_t table_value;
    for (int unsigned i = 0; i < 2 ** LogIndexW; i++) table_value[i] = log_entry(i);
    return table_value;
  endfunction

  localparam log_table_t LogTable = make_table();

  // 30 dB minus 10 log10 of the epoch length, in 1/16 dB
  function automatic logic [Cn0W-1:0] epoch_offset(logic [EpochLenW-1:0] code);
    case (code)
      2'd0: return Cn0W'(9'd480);
      2'd1: return Cn0W'(9'd432);
      2'd2: return Cn0W'(9'd384);
      default: return Cn0W'(9'd336);
    endcase
  endfunction

  function automatic logic [PosW-1:0] lead_one(logic [MagW-1:0] value);
    logic [PosW-1:0] pos;
    pos = '0;
    for (int unsigned i = 0; i < MagW; i++) if (value[i]) pos = PosW'(i);
    return pos;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LogIndexW-1:0] mantissa(logic [MagW-1:0] value, logic [PosW-1:0] pos);
    logic [MagW-1:0] aligned;
    aligned = value << (PosW'(MagW - 1) - pos);
    return aligned[MagW-2-:LogIndexW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Cycle 0: signs
  logic [4:0] valid_q;
  logic [MagW-1:0] sig0_q, noise0_q;
  logic low0_q, high0_q;
  logic [Cn0W-1:0] offset0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[3:0], valid_i};
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      sig0_q <= unsigned'(signal_i);
      noise0_q <= noise_i[Cn0SumW-1] ? '0 : unsigned'(noise_i);
      low0_q <= (signal_i <= 0);
      high0_q <= (signal_i > 0) && (noise_i <= 0);
      offset0_q <= epoch_offset(epoch_len_i) + bias_i;
    end
  end

  // Cycle 1: leading ones
  logic [MagW-1:0] sig1_q, noise1_q;
  logic [PosW-1:0] sig_pos1_q, noise_pos1_q;
  logic low1_q, high1_q;
  logic [Cn0W-1:0] offset1_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      sig1_q <= sig0_q;
      noise1_q <= noise0_q;
      sig_pos1_q <= lead_one(sig0_q);
      noise_pos1_q <= lead_one(noise0_q);
      low1_q <= low0_q;
      high1_q <= high0_q;
      offset1_q <= offset0_q;
    end
  end

  // Cycle 2: table logarithms, 1/256 log2 steps
  logic [LogW-1:0] sig_log2_q, noise_log2_q;
  logic low2_q, high2_q;
  logic [Cn0W-1:0] offset2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      sig_log2_q <= LogW'({sig_pos1_q, LogFracW'(1'b0)}) + LogW'(LogTable[mantissa(sig1_q, sig_pos1_q)]);
      noise_log2_q <= LogW'({noise_pos1_q, LogFracW'(1'b0)}) + LogW'(LogTable[mantissa(noise1_q, noise_pos1_q)]);
      low2_q <= low1_q;
      high2_q <= high1_q;
      offset2_q <= offset1_q;
    end
  end

  // Cycle 3: ratio
  logic signed [DiffW-1:0] diff3_q;
  logic low3_q, high3_q;
  logic [Cn0W-1:0] offset3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      diff3_q <= $signed({1'b0, sig_log2_q}) - $signed({1'b0, noise_log2_q});
      low3_q <= low2_q;
      high3_q <= high2_q;
      offset3_q <= offset2_q;
    end
  end

  // Cycle 4: dB scale
  logic signed [ProdW-1:0] prod4_q;
  logic low4_q, high4_q;
  logic [Cn0W-1:0] offset4_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      prod4_q <= ProdW'(diff3_q) * $signed({1'b0, DbScale});
      low4_q <= low3_q;
      high4_q <= high3_q;
      offset4_q <= offset3_q;
    end
  end

  // Cycle 5: offsets, rounding and clamp
  logic signed [TotalW-1:0] total;
  logic [Cn0W-1:0] cn0_q;
  logic valid5_q;

  assign total = TotalW'((prod4_q + signed'(ProdW'(16'd32768))) >>> 16) + signed'(TotalW'(offset4_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q <= 1'b0;
      cn0_q <= '0;
    end else begin
      valid5_q <= valid_q[4];
      if (valid_q[4]) begin
        if (low4_q || total < 0) cn0_q <= '0;
        else if (high4_q || total > signed'(TotalW'(Cn0Max))) cn0_q <= Cn0W'(Cn0Max);
        else cn0_q <= Cn0W'(unsigned'(total));
      end
    end
  end

  assign valid_o = valid5_q;
  assign cn0_o = cn0_q;

  `LGN_ASSERT_KNOWN(a_valid_known, valid_i)
  `LGN_ASSERT(a_cn0_known, valid_o |-> !$isunknown(cn0_o))

endmodule
