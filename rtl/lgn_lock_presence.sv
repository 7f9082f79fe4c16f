// Signal presence test of the lock unit. Each epoch result adds the prompt
// power and the meter's noise estimate to its channel's window sums in a row
// RAM, read in the result's cycle and written two cycles later. A full
// window has its level taken through the meter's logarithm path, and the
// level moves the channel between present and absent with hysteresis.
`include "lgn_assert.svh"

module lgn_lock_presence
  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import lgn_lock_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  valid_i,
    input chan_t                 chan_i,
    input gen_t                  gen_i,
    input logic [PowerW-1:0]     power_i,
    input noise_t                noise_i,
    input logic [EpochLenW-1:0]  epoch_len_i,

    input logic             clear_valid_i,
    input logic [AddrW-1:0] clear_chan_i,

    input chan_state_t [NumChannels-1:0] state_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input lock_cfg_t                     cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic  update_valid_o,
    output chan_t update_chan_o,
    output gen_t  update_gen_o,
    output logic  update_absent_o
);

  localparam int unsigned PresSumW = 64;
  localparam int unsigned CountW = MsW;
  localparam int unsigned PosW = $clog2(PresSumW);
  localparam int unsigned LogLatency = 6;
  localparam int unsigned NormTop = Cn0SumW - 3;
  localparam int unsigned Slots = 2 ** AddrW;

  typedef struct packed {
    logic [PresSumW-1:0] power;
    logic [PresSumW-1:0] noise;
    logic [CountW-1:0] count;
  } pres_row_t;

  // Noise estimate m 2^e in LSB^2, saturated far above any dump's power
  function automatic logic [PresSumW-1:0] noise_value(noise_t noise);
    if (noise.expo > NoiseExpW'(PresSumW - NoiseMantW - 2)) return {2'b0, {(PresSumW - 2) {1'b1}}};
    return PresSumW'(noise.mant) << noise.expo;
  endfunction

  function automatic logic [PosW-1:0] lead_one(logic [PresSumW-1:0] value);
    logic [PosW-1:0] pos;
    pos = '0;
    for (int unsigned i = 0; i < PresSumW; i++) if (value[i]) pos = PosW'(i);
    return pos;
  endfunction

  function automatic logic current(chan_t chan, gen_t gen, chan_state_t [Slots-1:0] state);
    return 32'(chan) < NumChannels && gen_current(state[chan[AddrW-1:0]], gen);
  endfunction

  // Reads by channel number see 2^AddrW entries, zero past the last channel
  chan_state_t [Slots-1:0] state_all;
  logic [Slots-1:0] fresh_all;
  logic [NumChannels-1:0] fresh_q;

  for (genvar c = 0; c < Slots; c++) begin : g_slot
    if (c < NumChannels) begin : g_channel
      assign state_all[c] = state_i[c];
      assign fresh_all[c] = fresh_q[c];
    end else begin : g_none
      assign state_all[c] = '0;
      assign fresh_all[c] = 1'b0;
    end
  end

  // Stage 0: row read, the epoch's terms and the window length
  logic valid1_q;
  chan_t chan1_q;
  gen_t gen1_q;
  logic [PresSumW-1:0] power1_q, noise1_q;
  logic counted1_q, fresh1_q;
  logic [CountW-1:0] length1_q;
  logic row_we;
  pres_row_t row_rdata, row2_q;
  chan_t chan2_q;
  gen_t gen2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid1_q <= 1'b0;
    else valid1_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      logic [CountW-1:0] length;
      length = cfg_i.presence_ms >> epoch_len_i;
      chan1_q <= chan_i;
      gen1_q <= gen_i;
      power1_q <= PresSumW'(power_i);
      noise1_q <= noise_value(noise_i);
      counted1_q <= noise_i.mant != '0;
      length1_q <= (length == '0) ? CountW'(1'b1) : length;
      fresh1_q <= fresh_all[chan_i[AddrW-1:0]];
    end
  end

  lgn_ram_sp #(
      .Depth(2 ** AddrW),
      .Width($bits(pres_row_t))
  ) u_row_ram (
      .clk_i  (clk_i),
      .req_i  (valid_i || row_we),
      .we_i   (row_we),
      .addr_i (row_we ? chan2_q[AddrW-1:0] : chan_i[AddrW-1:0]),
      .wdata_i(row2_q),
      .rdata_o(row_rdata)
  );

  // Stage 1: sums, and the window's end
  pres_row_t row1;
  logic valid2_q, full2_q;
  logic [PresSumW-1:0] power2_q, noise2_q;

  assign row1 = fresh1_q ? '0 : row_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
      full2_q  <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
      full2_q  <= valid1_q && counted1_q && (row1.count + CountW'(1'b1) >= length1_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      pres_row_t next;
      next = row1;
      if (counted1_q) begin
        next.power = row1.power + power1_q;
        next.noise = row1.noise + noise1_q;
        next.count = row1.count + CountW'(1'b1);
      end
      power2_q <= next.power;
      noise2_q <= next.noise;
      row2_q <= (counted1_q && next.count >= length1_q) ? '0 : next;
      chan2_q <= chan1_q;
      gen2_q <= gen1_q;
    end
  end

  // Stage 2: row write, and the shift that brings the power sum under the
  // width of the logarithm path
  logic eval2, empty2;
  logic [PresSumW:0] excess2;
  logic valid3_q;
  logic [PosW-1:0] shift3_q;
  logic [PresSumW-1:0] excess3_q, noise3_q;

  assign row_we = valid2_q && current(chan2_q, gen2_q, state_all);
  assign eval2 = row_we && full2_q;

  // The excess is formed a stage after the sums, because the row RAM's
  // output leaves no time for both in one cycle
  assign excess2 = {1'b0, power2_q} - {1'b0, noise2_q};
  assign empty2 = excess2[PresSumW] || excess2 == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fresh_q <= '0;
    else begin
      if (row_we) fresh_q[chan2_q[AddrW-1:0]] <= 1'b0;
      if (clear_valid_i) fresh_q[clear_chan_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid3_q <= 1'b0;
    else valid3_q <= eval2;
  end

  always_ff @(posedge clk_i) begin
    if (eval2) begin
      logic [PosW-1:0] pos;
      pos = lead_one(power2_q);
      shift3_q <= (pos > PosW'(NormTop)) ? pos - PosW'(NormTop) : '0;
      excess3_q <= empty2 ? '0 : excess2[PresSumW-1:0];
      noise3_q <= noise2_q;
    end
  end

  // Stage 3: operands of the logarithm path. An empty excess reads as a
  // level of minus infinity.
  logic signed [Cn0SumW-1:0] excess4, noise4;

  assign excess4 = signed'(Cn0SumW'(excess3_q >> shift3_q));
  assign noise4 = signed'(Cn0SumW'(noise3_q >> shift3_q));

  // Stages 4 to 9: level in 1/16 dB-Hz
  logic level_valid;
  logic [Cn0W-1:0] level;
  logic [EpochLenW-1:0] epoch_len3_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) epoch_len3_q <= epoch_len_i;
  end

  lgn_lock_cn0 u_level (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid3_q),
      .signal_i   (excess4),
      .noise_i    (noise4),
      .epoch_len_i(epoch_len3_q),
      .bias_i     ('0),
      .valid_o    (level_valid),
      .cn0_o      (level)
  );

  // Channel of each level in flight
  chan_t chan_q[3:3+LogLatency];
  gen_t gen_q[3:3+LogLatency];
  logic empty_q[3:3+LogLatency];

  always_ff @(posedge clk_i) begin
    chan_q[3] <= chan2_q;
    gen_q[3] <= gen2_q;
    empty_q[3] <= empty2;
    for (int unsigned s = 4; s <= 3 + LogLatency; s++) begin
      chan_q[s] <= chan_q[s-1];
      gen_q[s] <= gen_q[s-1];
      empty_q[s] <= empty_q[s-1];
    end
  end

  // Decision with hysteresis. The first level of a generation compares with
  // the present level alone.
  logic was_present, below_present, below_absent;

  assign was_present = state_all[chan_q[3+LogLatency][AddrW-1:0]].presence_known &&
                       !state_all[chan_q[3+LogLatency][AddrW-1:0]].absent;
  assign below_present = empty_q[3+LogLatency] || (level < cfg_i.present_cn0);
  assign below_absent = empty_q[3+LogLatency] || (level < cfg_i.absent_cn0);

  assign update_valid_o = level_valid && current(chan_q[3+LogLatency], gen_q[3+LogLatency], state_all);
  assign update_chan_o = chan_q[3+LogLatency];
  assign update_gen_o = gen_q[3+LogLatency];
  assign update_absent_o = was_present ? below_absent : below_present;

  // Assertions
  `LGN_ASSERT(a_rate, valid_i |=> !valid_i ##1 !valid_i ##1 !valid_i)
  `LGN_ASSERT_NEVER(a_row_clash, valid_i && row_we)

endmodule
