// Interval pipeline of the lock unit: phase-lock, false-lock and cycle-slip
// detectors and the per-channel mode machine. An interval waits for grid
// cycle 2, has its prompt normalized and squared, the meter's noise taken off
// its power and its threshold products formed over eight cycles, and then
// reads, updates and writes its row of the mode RAM in cycles 8 to 11. The
// claim margin is formed beside the front stages. The waits of the mode
// machine scale with the settling time of the set that ran the interval.
// Register reads of the lock time use grid cycle 0.
`include "lgn_assert.svh"

module lgn_mode
  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import lgn_lock_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] grid_i,

    input logic          obs_valid_i,
    input interval_obs_t obs_i,

    input logic             clear_valid_i,
    input logic [AddrW-1:0] clear_chan_i,

    input chan_state_t [NumChannels-1:0]                 state_i,
    input logic        [NumChannels-1:0][EpochLenW-1:0] epoch_len_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input lock_cfg_t                                     cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                 time_req_i,
    input  logic [    AddrW-1:0] time_chan_i,
    output logic                 time_valid_o,
    output logic [LockTimeW-1:0] time_o,

    output logic        result_valid_o,
    output itv_result_t result_o
);

  localparam int unsigned Stages = 12;
  localparam int unsigned NormW = 16;
  localparam int unsigned NormTop = NormW - 2;
  localparam int unsigned SquareW = 2 * NormW;
  localparam int unsigned TermW = SquareW + 2;
  localparam int unsigned DetW = TermW + 8;
  localparam int unsigned FreqW = DiscrimOutW + 9;
  localparam int unsigned BoundW = FreqW + 2;
  localparam int unsigned MarginW = DetW + 2;
  localparam int unsigned ClaimW = MarginW + 2;
  localparam int unsigned PosW = $clog2(SumW);
  localparam int unsigned TmsW = IntervalW + 3;
  localparam int unsigned NoiseProdW = IntervalW + NoiseMantW;
  localparam int unsigned ExpW = 8;
  localparam int unsigned ScaledW = SettleW + 8;

  // Intervals without a claim after a false-lock step, up to 2^8
  localparam int unsigned BlockW = 9;

  typedef struct packed {
    logic signed [DetW-1:0] lock_on;
    logic signed [DetW-1:0] lock_off;
    logic signed [FreqW-1:0] freq;
    logic signed [DiscrimOutW-1:0] last_phase;
    logic seen;
    logic [7:0] intervals;
    logic [3:0] fails;
    logic [MsW-1:0] mode_time;
    logic [MsW-1:0] fll_time;
    logic [MsW-1:0] low_time;
    logic [LockTimeW-1:0] lock_time;
    logic held;
    logic [BlockW-1:0] step_block;
  } mode_row_t;

  typedef struct packed {
    chan_t chan;
    gen_t gen;
    logic [IntervalW-1:0] t;
    logic signed [DiscrimOutW-1:0] phase;
    logic signed [DiscrimOutW-1:0] freq;
    logic [EpochLenW-1:0] epoch_len;
    logic [SettleW-1:0] settle;
    logic pll;
    logic fll;
  } item_t;

  function automatic logic [MsW-1:0] sat_add_ms(logic [MsW-1:0] a, logic [TmsW-1:0] b);
    logic [MsW:0] sum;
    sum = {1'b0, a} + (MsW + 1)'(b);
    return sum[MsW] ? '1 : sum[MsW-1:0];
  endfunction

  function automatic logic [PosW-1:0] lead_one(logic [SumW-1:0] value);
    logic [PosW-1:0] pos;
    pos = '0;
    for (int unsigned i = 0; i < SumW; i++) if (value[i]) pos = PosW'(i);
    return pos;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [NormW-1:0] normalize(logic signed [SumW-1:0] value, logic [PosW-1:0] pos);
    logic signed [SumW-1:0] shifted;
    if (pos > PosW'(NormTop)) shifted = value >>> (pos - PosW'(NormTop));
    else shifted = value <<< (PosW'(NormTop) - pos);
    return NormW'(shifted);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Wait in ms, the settle times scale / 16, at least the floor
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MsW-1:0] scaled_wait(logic [SettleW-1:0] settle, logic [7:0] scale,
                                                 logic [MsW-1:0] floor);
    logic [ScaledW-1:0] product;
    logic [ScaledW-5:0] wait_ms;
    product = ScaledW'(settle) * ScaledW'(scale);
    wait_ms = product[ScaledW-1:4];
    if (wait_ms <= (ScaledW - 4)'(floor)) return floor;
    return (wait_ms[ScaledW-5:MsW] != '0) ? '1 : wait_ms[MsW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Input hold until grid cycle 2
  logic issue;
  /* verilator lint_off UNUSEDSIGNAL */
  interval_obs_t hold_q;
  /* verilator lint_on UNUSEDSIGNAL */

  lgn_lock_hold #(
      .Width($bits(interval_obs_t)),
      .Grid (2'd2)
  ) u_hold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .grid_i (grid_i),
      .valid_i(obs_valid_i),
      .data_i (obs_i),
      .issue_o(issue),
      .data_o (hold_q)
  );

  // Stage valids and items. An item is dropped once its generation is no
  // longer the channel's, and the later stages use only part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Stages-1:0] valid_q;
  item_t item_q[1:Stages-1];
  /* verilator lint_on UNUSEDSIGNAL */
  item_t item0;
  logic valid0;

  // Reads by channel number see 2^AddrW entries, zero past the last channel
  localparam int unsigned Slots = 2 ** AddrW;
  chan_state_t [Slots-1:0] state_all;
  logic [Slots-1:0][EpochLenW-1:0] epoch_len_all;

  for (genvar c = 0; c < Slots; c++) begin : g_slot
    if (c < NumChannels) begin : g_channel
      assign state_all[c] = state_i[c];
      assign epoch_len_all[c] = epoch_len_i[c];
    end else begin : g_none
      assign state_all[c] = '0;
      assign epoch_len_all[c] = '0;
    end
  end

  function automatic logic current(logic [AddrW-1:0] chan, gen_t gen, chan_state_t [Slots-1:0] state);
    return gen_current(state[chan], gen);
  endfunction

  assign item0 = '{
          chan: hold_q.chan,
          gen: hold_q.gen,
          t: hold_q.t,
          phase: hold_q.phase,
          freq: hold_q.freq,
          epoch_len: epoch_len_all[hold_q.chan[AddrW-1:0]],
          settle: hold_q.settle,
          pll: hold_q.loop_mode == 2'(ModePll),
          fll: hold_q.loop_mode == 2'(ModeFll)
      };
  assign valid0 = issue && current(item0.chan[AddrW-1:0], item0.gen, state_all);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[Stages-2:0], valid0};
  end

  always_ff @(posedge clk_i) begin
    item_q[1] <= item0;
    for (int unsigned s = 2; s < Stages; s++) item_q[s] <= item_q[s-1];
  end

  // Stage 1: magnitudes, and the noise of the interval sum
  logic signed [SumW-1:0] in1_q, qn1_q;
  logic [SumW-1:0] mag1_q;
  logic [NoiseProdW-1:0] noise1_q;
  logic [NoiseExpW-1:0] expo1_q;

  always_ff @(posedge clk_i) begin
    if (valid0) begin
      logic [SumW-1:0] abs_i, abs_q;
      noise_t noise;
      noise = state_all[item0.chan[AddrW-1:0]].noise;
      noise1_q <= NoiseProdW'(hold_q.t) * NoiseProdW'(noise.mant);
      expo1_q <= noise.expo;
      abs_i = unsigned'(hold_q.prompt.i[SumW-1] ? -hold_q.prompt.i : hold_q.prompt.i);
      abs_q = unsigned'(hold_q.prompt.q[SumW-1] ? -hold_q.prompt.q : hold_q.prompt.q);
      in1_q <= hold_q.prompt.i;
      qn1_q <= hold_q.prompt.q;
      mag1_q <= (abs_i > abs_q) ? abs_i : abs_q;
    end
  end

  // Leading one of twice the noise amplitude, the floor of the normalization
  function automatic logic [PosW-1:0] noise_pos(logic [NoiseProdW-1:0] noise, logic [NoiseExpW-1:0] expo);
    logic [NoiseExpW+1:0] half;
    logic [PosW-1:0] lead;
    lead = '0;
    for (int unsigned i = 0; i < NoiseProdW; i++) if (noise[i]) lead = PosW'(i);
    if (noise == '0) return '0;
    half = ((NoiseExpW + 2)'(lead) + (NoiseExpW + 2)'(expo)) >> 1;
    return (half >= (NoiseExpW + 2)'(SumW - 1)) ? PosW'(SumW - 1) : PosW'(half + 1'b1);
  endfunction

  // Stage 2: leading one of the larger part. A prompt below twice the noise
  // amplitude is normalized as if it were that large. Otherwise the noise,
  // scaled by the prompt's own power, has no bound where the prompt is
  // small, and such intervals claim lock at low C/N0.
  logic signed [SumW-1:0] in2_q, qn2_q;
  logic [PosW-1:0] pos2_q;
  logic zero2_q;
  logic [NoiseProdW-1:0] noise2_q, noise3_q;
  logic [NoiseExpW-1:0] expo2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      noise2_q <= noise1_q;
      expo2_q <= expo1_q;
      in2_q <= in1_q;
      qn2_q <= qn1_q;
      pos2_q <= (lead_one(mag1_q) > noise_pos(noise1_q, expo1_q)) ? lead_one(mag1_q) : noise_pos(noise1_q, expo1_q);
      zero2_q <= (mag1_q == '0);
    end
  end

  // Stage 3: normalized prompt, and the noise exponent after the same
  // normalization. A prompt shifted right by s has its power, and so the
  // noise, shifted by 2s.
  logic signed [NormW-1:0] in3_q, qn3_q;
  logic signed [ExpW-1:0] expo3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      noise3_q <= zero2_q ? '0 : noise2_q;
      expo3_q <= signed'(ExpW'(expo2_q)) + signed'(ExpW'(2 * NormTop)) - signed'(ExpW'({pos2_q, 1'b0}));
      in3_q <= zero2_q ? signed'(NormW'(1'b0)) : normalize(in2_q, pos2_q);
      qn3_q <= zero2_q ? signed'(NormW'(1'b0)) : normalize(qn2_q, pos2_q);
    end
  end

  // Stage 4: squares, and the noise in the units of the squares, saturated
  logic [SquareW-1:0] ii4_q, qq4_q, noise4_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      logic [63:0] wide;
      if (expo3_q < 0) begin
        noise4_q <= (expo3_q <= -signed'(ExpW'(NoiseProdW))) ? '0 :
            SquareW'(noise3_q >> unsigned'(-expo3_q));
      end else begin
        wide = 64'(noise3_q) << expo3_q[5:0];
        if (noise3_q == '0) noise4_q <= '0;
        else if (expo3_q > signed'(ExpW'(SquareW)) || wide[63:SquareW] != '0) noise4_q <= '1;
        else noise4_q <= wide[SquareW-1:0];
      end
      ii4_q <= unsigned'(SquareW'(in3_q) * SquareW'(in3_q));
      qq4_q <= unsigned'(SquareW'(qn3_q) * SquareW'(qn3_q));
    end
  end

  // Stage 5: difference of the squares, and their sum less the noise. The
  // noise is subtracted from every interval, so the filtered sum can only
  // read low by the noise of a few intervals, never by a clamp's bias.
  logic signed [TermW-1:0] diff5_q, sum5_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      diff5_q <= $signed({2'b0, ii4_q}) - $signed({2'b0, qq4_q});
      sum5_q  <= $signed({2'b0, ii4_q}) + $signed({2'b0, qq4_q}) - $signed({2'b0, noise4_q});
    end
  end

  // Local copies of the thresholds. They change only by a register write, and
  // the copies keep the register block's fanout out of the product stage.
  // They load every cycle, also in reset, so they need no reset of their own.
  logic [15:0] pld_on_q, pld_off_q;

  always_ff @(posedge clk_i) begin
    pld_on_q  <= cfg_i.pld_on;
    pld_off_q <= cfg_i.pld_off;
  end

  // Stages 6 and 7: threshold products, each threshold split into bytes. Stage
  // 6 forms the two byte products and stage 7 adds them, so that no stage
  // holds a whole multiplier and its carry chain.
  localparam int unsigned ByteProdW = TermW + 9;
  localparam int unsigned ProdSumW = ByteProdW + 8;
  localparam int unsigned ProdW = ProdSumW - 16;

  logic signed [TermW-1:0] diff6_q, diff7_q;
  logic signed [ByteProdW-1:0] on_upper6_q, on_lower6_q, off_upper6_q, off_lower6_q;
  logic signed [ProdW-1:0] on7_q, off7_q;

  function automatic logic signed [ByteProdW-1:0] byte_product(logic [7:0] factor,
                                                            logic signed [TermW-1:0] term);
    return signed'(ByteProdW'(signed'({1'b0, factor}))) * ByteProdW'(term);
  endfunction

  function automatic logic signed [ProdW-1:0] threshold_sum(logic signed [ByteProdW-1:0] upper,
                                                         logic signed [ByteProdW-1:0] lower);
    logic signed [ProdSumW-1:0] total;
    total = (ProdSumW'(upper) <<< 8) + ProdSumW'(lower);
    return ProdW'(total >>> 16);
  endfunction

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      diff6_q <= diff5_q;
      on_upper6_q <= byte_product(pld_on_q[15:8], sum5_q);
      on_lower6_q <= byte_product(pld_on_q[7:0], sum5_q);
      off_upper6_q <= byte_product(pld_off_q[15:8], sum5_q);
      off_lower6_q <= byte_product(pld_off_q[7:0], sum5_q);
    end
    if (valid_q[5]) begin
      diff7_q <= diff6_q;
      on7_q <= threshold_sum(on_upper6_q, on_lower6_q);
      off7_q <= threshold_sum(off_upper6_q, off_lower6_q);
    end
  end

  // Stage 8: detector inputs, and the row read on grid 2
  logic signed [TermW-1:0] on8_q, off8_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      on8_q  <= TermW'(ProdW'(diff7_q) - on7_q);
      off8_q <= TermW'(ProdW'(diff7_q) - off7_q);
    end
  end

  logic row_req, row_we, row_read, time_pending_q, time_read, time_fresh_q;
  logic [AddrW-1:0] time_chan_q;
  mode_row_t row_rdata, row11_q;
  logic [NumChannels-1:0] fresh_q;
  logic [Slots-1:0] fresh_all;

  for (genvar c = 0; c < Slots; c++) begin : g_fresh
    if (c < NumChannels) begin : g_channel
      assign fresh_all[c] = fresh_q[c];
    end else begin : g_none
      assign fresh_all[c] = 1'b0;
    end
  end
  logic fresh9_q;

  assign row_read = valid_q[7];
  assign row_we = valid_q[10] && current(item_q[11].chan[AddrW-1:0], item_q[11].gen, state_all);
  assign time_read = time_pending_q && (grid_i == 2'd0);
  assign row_req = row_read || row_we || time_read;

  lgn_ram_sp #(
      .Depth(NumChannels),
      .Width($bits(mode_row_t))
  ) u_row_ram (
      .clk_i  (clk_i),
      .req_i  (row_req),
      .we_i   (row_we),
      .addr_i (row_we ? item_q[11].chan[AddrW-1:0] : (time_read ? time_chan_q : item_q[8].chan[AddrW-1:0])),
      .wdata_i(row11_q),
      .rdata_o(row_rdata)
  );

  // Rows not yet written since a start read as the initial row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fresh_q <= '0;
    else begin
      if (row_we) fresh_q[item_q[11].chan[AddrW-1:0]] <= 1'b0;
      if (clear_valid_i) fresh_q[clear_chan_i] <= 1'b1;
    end
  end

  // Lock time reads for the registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_pending_q <= 1'b0;
      time_valid_o <= 1'b0;
      time_chan_q <= '0;
      time_fresh_q <= 1'b0;
    end else begin
      time_valid_o <= time_read;
      if (time_req_i) begin
        time_pending_q <= 1'b1;
        time_chan_q <= time_chan_i;
      end else if (time_read) begin
        time_pending_q <= 1'b0;
      end
      if (time_read) time_fresh_q <= fresh_all[time_chan_q];
    end
  end

  assign time_o = time_fresh_q ? '0 : row_rdata.lock_time;

  // Claim margin beside stages 0 to 8
  logic [MarginW-1:0] margin9;
  logic margin_restart;
  itv_result_t result11_q;

  assign margin_restart = result11_q.mode_change &&
                          (result11_q.mode == ChanModePllStart || result11_q.mode == ChanModeReentry);

  lgn_lock_margin #(
      .NumChannels(NumChannels),
      .NoiseW     (SquareW),
      .MarginW    (MarginW)
  ) u_margin (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_i      (valid0),
      .valid_i      (valid_q[7:0]),
      .cn0_valid_i  (state_all[item0.chan[AddrW-1:0]].cn0_valid),
      .cn0_i        (state_all[item0.chan[AddrW-1:0]].cn0),
      .t_i          (hold_q.t),
      .epoch_len_i  (item0.epoch_len),
      .noise_i      (noise4_q),
      .chan_i       (item_q[7].chan[AddrW-1:0]),
      .write_i      (row_we),
      .write_chan_i (item_q[11].chan[AddrW-1:0]),
      .restart_i    (margin_restart),
      .clear_valid_i(clear_valid_i),
      .clear_chan_i (clear_chan_i),
      .cfg_i        (cfg_i),
      .margin_o     (margin9)
  );

  logic signed [TermW-1:0] on9_q, off9_q;
  logic [MsW-1:0] pullin_wait9_q, hold_wait9_q, rehold_wait9_q, start_wait9_q, reentry_wait9_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      fresh9_q <= fresh_all[item_q[8].chan[AddrW-1:0]];
      pullin_wait9_q <= scaled_wait(item_q[8].settle, cfg_i.pullin_scale, cfg_i.pullin_ms);
      hold_wait9_q <= scaled_wait(item_q[8].settle, cfg_i.hold_scale, cfg_i.hold_ms);
      rehold_wait9_q <= scaled_wait(item_q[8].settle, cfg_i.rehold_scale, cfg_i.hold_ms);
      start_wait9_q <= scaled_wait(item_q[8].settle, cfg_i.timeout_scale, cfg_i.start_timeout_ms);
      reentry_wait9_q <= scaled_wait(item_q[8].settle, cfg_i.timeout_scale, cfg_i.timeout_ms);
      on9_q <= on8_q;
      off9_q <= off8_q;
    end
  end

  // Stage 9: row, leaks, timers and the phase jump
  mode_row_t row9, row10_q;
  logic signed [DetW-1:0] on_leak10_q, off_leak10_q;
  logic signed [FreqW-1:0] freq_leak10_q;
  logic signed [BoundW-1:0] freq_high10_q, freq_low10_q, strong_high10_q, strong_low10_q;
  logic signed [BoundW-1:0] half_high10_q, half_low10_q;
  logic [MsW-1:0] mode_time10_q, fll_time10_q, low_time10_q;
  logic [LockTimeW-1:0] lock_time10_q;
  logic jump10_q;
  logic [7:0] intervals10_q;
  logic [BlockW-1:0] block10_q;
  logic block_done10_q;
  logic signed [TermW-1:0] on10_q, off10_q;
  logic signed [ClaimW-1:0] claim10_q;
  logic [MsW-1:0] pullin_wait10_q, hold_wait10_q, rehold_wait10_q, start_wait10_q, reentry_wait10_q;

  // A started channel's first row runs the false-lock block while the
  // false-lock filter fills, because a claim made before the filter can flag
  // a false lock would otherwise stand on an open loop off the carrier
  always_comb begin
    row9 = row_rdata;
    if (fresh9_q) begin
      row9 = '0;
      row9.step_block = BlockW'(1'b1) << cfg_i.false_shift;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      item_t it;
      logic [TmsW-1:0] t_ms;
      logic signed [DiscrimOutW-1:0] step;
      logic [DiscrimOutW-1:0] step_abs;
      logic [LockTimeW:0] lock_sum;
      it = item_q[9];
      t_ms = TmsW'(it.t) << it.epoch_len;
      step = it.phase - row9.last_phase;
      step_abs = unsigned'(step[DiscrimOutW-1] ? -step : step);
      lock_sum = {1'b0, row9.lock_time} + (LockTimeW + 1)'(it.t);
      row10_q <= row9;
      on_leak10_q <= row9.lock_on >>> cfg_i.pld_shift;
      off_leak10_q <= row9.lock_off >>> cfg_i.pld_shift;
      freq_leak10_q <= row9.freq >>> cfg_i.false_shift;
      freq_high10_q <= BoundW'(it.freq) - signed'(BoundW'({1'b0, cfg_i.false_thr} + 17'd1) << cfg_i.false_shift);
      freq_low10_q <= BoundW'(it.freq) + signed'(BoundW'(cfg_i.false_thr) << cfg_i.false_shift);
      strong_high10_q <= BoundW'(it.freq) - signed'(BoundW'({1'b0, cfg_i.false_thr, 1'b1}) << cfg_i.false_shift);
      strong_low10_q <= BoundW'(it.freq) + signed'(BoundW'({1'b0, cfg_i.false_thr, 1'b0}) << cfg_i.false_shift);
      half_high10_q <= BoundW'(it.freq) - signed'(BoundW'({2'b0, cfg_i.false_thr[15:1]} + 17'd1) << cfg_i.false_shift);
      half_low10_q <= BoundW'(it.freq) + signed'(BoundW'(cfg_i.false_thr[15:1]) << cfg_i.false_shift);
      mode_time10_q <= sat_add_ms(row9.mode_time, t_ms);
      fll_time10_q <= (!it.fll || it.settle == '0) ? row9.fll_time : sat_add_ms(row9.fll_time, t_ms);
      low_time10_q <= sat_add_ms(row9.low_time, t_ms);
      lock_time10_q <= lock_sum[LockTimeW] ? '1 : lock_sum[LockTimeW-1:0];
      jump10_q <= row9.seen && (step_abs > cfg_i.slip_thr);
      intervals10_q <= (row9.intervals == '1) ? row9.intervals : row9.intervals + 8'd1;
      block10_q <= (row9.step_block == '0) ? '0 : row9.step_block - BlockW'(1'b1);
      block_done10_q <= (row9.step_block <= BlockW'(1'b1));
      on10_q <= on9_q;
      claim10_q <= ClaimW'(on9_q) - signed'(ClaimW'(margin9)) - ClaimW'(1);
      off10_q <= off9_q;
      pullin_wait10_q <= pullin_wait9_q;
      hold_wait10_q <= hold_wait9_q;
      rehold_wait10_q <= rehold_wait9_q;
      start_wait10_q <= start_wait9_q;
      reentry_wait10_q <= reentry_wait9_q;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 10: detectors and the mode machine
  mode_row_t row10_d;
  itv_result_t result10;

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    item_t it;
    chan_state_t st;
    logic lock_new, slip, false_new, strong_new, low, changed, fresh_pll, hold_done, failed, sync_reset, signal;
    logic fl_step, step_down;
    logic pll_ready;
    logic signed [BoundW-1:0] freq_above, freq_below, strong_above, strong_below, half_above, half_below;
    logic signed [ClaimW-1:0] claim_excess;
    logic [LockTimeW+2:0] lock_ms;
    chan_mode_e next;

    it = item_q[10];
    st = state_all[it.chan[AddrW-1:0]];
    row10_d = row10_q;
    fresh_pll = 1'b0;
    failed = 1'b0;
    sync_reset = 1'b0;

    // Leaky sums
    row10_d.lock_on = row10_q.lock_on + DetW'(on10_q) - on_leak10_q;
    row10_d.lock_off = row10_q.lock_off + DetW'(off10_q) - off_leak10_q;
    row10_d.freq = row10_q.freq + FreqW'(it.freq) - freq_leak10_q;
    row10_d.intervals = intervals10_q;
    row10_d.last_phase = it.phase;
    row10_d.seen = 1'b1;

    // False lock, |F >>> Cf| above the threshold, is found by comparing the
    // new sum with the threshold's bounds shifted up, which stage 9 took off
    // the new input. The shift and the magnitude would otherwise follow the
    // sum in this stage, ahead of the claim.
    freq_above = BoundW'(row10_q.freq) - BoundW'(freq_leak10_q) + freq_high10_q;
    freq_below = BoundW'(row10_q.freq) - BoundW'(freq_leak10_q) + freq_low10_q;
    false_new = it.pll && (!freq_above[BoundW-1] || freq_below[BoundW-1]);

    // Strong false lock sets above twice the threshold and clears at or
    // below half of it, with the same bounds taken off in stage 9
    strong_above = BoundW'(row10_q.freq) - BoundW'(freq_leak10_q) + strong_high10_q;
    strong_below = BoundW'(row10_q.freq) - BoundW'(freq_leak10_q) + strong_low10_q;
    half_above = BoundW'(row10_q.freq) - BoundW'(freq_leak10_q) + half_high10_q;
    half_below = BoundW'(row10_q.freq) - BoundW'(freq_leak10_q) + half_low10_q;
    strong_new = it.pll && (!strong_above[BoundW-1] || strong_below[BoundW-1] ||
                            (st.fl_strong && (!half_above[BoundW-1] || half_below[BoundW-1])));

    // False-lock block. Claims wait 2^Cf intervals after a false lock, so that
    // an open loop held 1/(2T) off the carrier cannot claim where noise takes
    // the flag below the threshold for an interval or two.
    row10_d.step_block = block10_q;
    if (false_new) row10_d.step_block = BlockW'(1'b1) << cfg_i.false_shift;

    // False-lock step. An adaptive channel's strong false lock asks the loop
    // for half a cycle per interval toward the signal at once, and the
    // filter starts again. The step starts the same block, because the steps
    // of an open loop never reach the NCO.
    fl_step = st.adaptive && strong_new;
    step_down = row10_d.freq[FreqW-1];
    if (fl_step) begin
      row10_d.freq = '0;
      row10_d.step_block = BlockW'(1'b1) << cfg_i.false_shift;
      false_new = 1'b0;
      strong_new = 1'b0;
    end
    // The claim needs D_on above its margin. Stage 9 took the margin and one
    // off the new input, so a sign tells D_on > margin, which for a margin of
    // zero is the plain D_on > 0.
    claim_excess = ClaimW'(row10_q.lock_on) - ClaimW'(on_leak10_q) + claim10_q;

    // Phase lock and slips. With the noise taken off, both detector terms
    // average to zero without a signal, so a claim also needs a C/N0 of at
    // least LOST_CN0 once it is valid. Strong false lock, which the step
    // clears in adaptive operation, ends a claim of a host channel.
    signal = !st.cn0_valid || (st.cn0 >= cfg_i.lost_cn0);
    if (st.phase_lock) lock_new = signal && !row10_d.lock_off[DetW-1] && !strong_new;
    else lock_new = signal && (intervals10_q >= cfg_i.pld_settle) && !claim_excess[ClaimW-1] && !false_new &&
                    !strong_new && block_done10_q && !fl_step;
    slip = st.phase_lock && jump10_q;
    row10_d.lock_time = (slip || !lock_new) ? '0 : lock_time10_q;
    lock_ms = (LockTimeW + 3)'(row10_d.lock_time) << it.epoch_len;
    hold_done = lock_new && lock_ms >= (LockTimeW + 3)'((st.mode == ChanModeReentry) ? rehold_wait10_q : hold_wait10_q);

    // Mode machine. An unknown presence counts as present.
    low = st.cn0_valid && (st.cn0 < cfg_i.lost_cn0);
    pll_ready = st.cn0_valid && (fll_time10_q >= pullin_wait10_q) && !st.absent && (st.hold == HoldPass);
    next = st.mode;
    if (st.adaptive && st.mode != ChanModeIdle && st.mode != ChanModeLost) begin
      if (low && low_time10_q >= cfg_i.lost_ms) begin
        next = ChanModeLost;
      end else begin
        case (st.mode)
          ChanModePullIn: begin
            if (pll_ready && st.cn0 >= cfg_i.pll_cn0) next = ChanModePllStart;
          end
          // The start-up PLL must hold lock long enough to settle the rate
          // state the pull-in FLL left, or the narrower adaptive loop slips on it
          ChanModePllStart: begin
            if (hold_done) next = ChanModeAdaptive;
            else if (mode_time10_q >= start_wait10_q) next = ChanModeFallback;
          end
          ChanModeAdaptive: begin
            if (st.hold == HoldFail || (!lock_new && (row10_q.held || mode_time10_q >= cfg_i.timeout_ms)))
              next = ChanModeFallback;
          end
          // Re-entry waits for the FLL to settle, as after pull-in
          ChanModeFallback: begin
            if (pll_ready && st.cn0 >= cfg_i.reentry_cn0) next = ChanModeReentry;
          end
          ChanModeReentry: begin
            if (hold_done) next = ChanModeAdaptive;
            else if (mode_time10_q >= reentry_wait10_q) begin
              next = ChanModeFallback;
              failed = !st.absent;
            end
          end
          ChanModeIdle, ChanModeLost: next = st.mode;
          default: next = st.mode;
        endcase
      end
      changed = (next != st.mode);
      row10_d.low_time = low ? low_time10_q : '0;
      row10_d.mode_time = changed ? '0 : mode_time10_q;
      row10_d.fll_time = changed ? '0 : fll_time10_q;
      row10_d.held = changed ? lock_new : (row10_q.held || lock_new);

      // Failed re-entries, counted up to the sync clear
      if (changed && st.mode == ChanModeReentry && next == ChanModeAdaptive) row10_d.fails = '0;
      if (failed) begin
        sync_reset = (cfg_i.reentry_fails != '0) && (row10_q.fails + 4'd1 >= cfg_i.reentry_fails);
        row10_d.fails = (sync_reset || row10_q.fails == '1) ? '0 : row10_q.fails + 4'd1;
      end

      // A lock seen under the FLL alone says nothing about the PLL, so the
      // detector starts again when a PLL state is entered from one
      fresh_pll = changed && (next == ChanModePllStart || next == ChanModeReentry);
      if (fresh_pll) begin
        row10_d.lock_on = '0;
        row10_d.lock_off = '0;
        row10_d.intervals = '0;
        row10_d.lock_time = '0;
        row10_d.held = 1'b0;
        row10_d.freq = '0;
        row10_d.step_block = '0;
        lock_new = 1'b0;
        false_new = 1'b0;
        strong_new = 1'b0;
      end
    end else begin
      changed = 1'b0;
    end

    result10 = '{
        chan: it.chan,
        gen: it.gen,
        phase_lock: lock_new,
        false_lock: false_new,
        fl_strong: strong_new,
        slip: slip,
        mode_change: changed,
        mode: next,
        sync_reset: sync_reset,
        fl_step: fl_step,
        step_down: step_down
    };
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 11: row write and result
  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      row11_q <= row10_d;
      result11_q <= result10;
    end
  end

  assign result_valid_o = row_we;
  assign result_o = result11_q;

  // Assertions
  `LGN_ASSERT(a_issue_grid, valid0 |-> grid_i == 2'd2)
  `LGN_ASSERT(a_row_alone, valid_q[7] |-> !valid_q[8] && !valid_q[9] && !valid_q[10])
  `LGN_ASSERT(a_write_grid, row_we |-> grid_i == 2'd1)
  `LGN_ASSERT_NEVER(a_time_clash, time_read && (row_read || row_we))
  `LGN_ASSERT_NEVER(a_time_overrun, time_req_i && time_pending_q)
  `LGN_ASSERT(a_result_known, result_valid_o |-> !$isunknown(result_o))

endmodule
