// L1 to L5 handover sequencer of channel control. A handover asks the source's bank for
// a capture at the source's next primary epoch start, scales its carrier frequency and
// rate by 115/154, carries its bit or secondary phase over to the target's secondary
// indices, and starts the target at chip 0 a programmed offset after the capture. Only
// one handover runs at a time, and a capture that is still outstanding after a cancel
// is waited for, because the banks answer every capture command. A capture of epoch 0
// or 1 is never used, and the next epoch is captured instead.
`include "lgn_assert.svh"

module lgn_handover
  import lgn_pkg::*;
  import lgn_host_pkg::*;
#(
    parameter int unsigned NumChannels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Accepted handover write of the target
    input logic       start_i,
    input chan_t      target_i,
    input chan_regs_t target_regs_i,

    output logic  busy_o,
    output chan_t target_o,
    output logic  refused_o,

    // Source lookup, for the channel named on source_o
    output chan_t source_o,
    input  logic  source_running_i,
    input  band_e source_band_i,
    input  gen_t  source_gen_i,

    // Host starts and stops as channel control issues them
    input logic  host_cmd_i,
    input chan_t host_chan_i,

    input logic [MaxBands-1:0][CarrFreqW-1:0] band_if_i,

    input logic     capture_valid_i,
    input capture_t capture_i,

    output chan_t      sync_chan_o,
    input  sync_view_t sync_view_i,

    output logic      cmd_req_o,
    output chan_cmd_t cmd_o,
    input  logic      cmd_gnt_i
);

  localparam int unsigned PhaseW = SecIndexW;
  localparam int unsigned PhaseL5W = 14;

  typedef enum logic [3:0] {
    StateIdle,
    StateCheck,
    StateCapture,
    StateWait,
    StateEpoch,
    StatePhase,
    StateSecondary,
    StateStart,
    StateDrain
  } state_e;

  state_e state_q;
  chan_t target_q;
  chan_regs_t regs_q;
  gen_t source_gen_q;
  capture_t capture_q;
  sync_view_t sync_q;
  logic refused_q;
  logic drain_refused_q;
  logic target_cmd;
  logic unused_fields;
  logic source_stop;

  // Scaled carrier
  logic freq_valid;
  logic rate_valid;
  logic signed [CarrFreqW:0] freq_offset;
  logic signed [CarrFreqW:0] freq_scaled;
  logic signed [CarrRateW-1:0] rate_scaled;
  logic signed [CarrFreqW-1:0] if_l5_q;
  logic signed [CarrFreqW-1:0] carr_freq_q;
  logic signed [CarrRateW-1:0] carr_rate_q;
  logic scale_start;

  // Epoch phase
  logic epoch_start;
  logic epoch_busy;
  logic [BitPhaseW-1:0] epoch_rem;
  logic [BitPhaseW-1:0] bit_period;
  logic [BitPhaseW:0] bit_offset;
  logic [PhaseW-1:0] phase;
  logic have_phase;
  logic have_phase_q;
  logic phase_done_q;
  logic [3:0] epoch_len;
  logic [PhaseL5W-1:0] phase_l5_q;
  logic sec_start;
  logic [1:0] sec_busy;
  logic [1:0][SecLenW-1:0] sec_len;
  logic [1:0][SecLenW-1:0] sec_rem;
  logic [1:0][SecIndexW-1:0] sec_index;

  // Fields of the record and the capture that a start takes from elsewhere
  assign unused_fields = ^{regs_q.cfg_written, regs_q.code_len_written, regs_q.sec_data,
                           regs_q.sec_pilot, capture_q.chan, capture_q.gen, capture_q.running,
                           capture_q.epoch, capture_q.carr_freq, capture_q.carr_rate,
                           freq_scaled[CarrFreqW], sync_q.tracking};

  assign target_cmd = host_cmd_i && (host_chan_i == target_q);
  assign source_stop = host_cmd_i && (host_chan_i == regs_q.handover.source);

  // Sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      target_q <= '0;
      regs_q <= '0;
      source_gen_q <= '0;
      capture_q <= '0;
      sync_q <= '0;
      refused_q <= 1'b0;
      drain_refused_q <= 1'b0;
    end else begin
      refused_q <= 1'b0;
      case (state_q)
        StateIdle: begin
          if (start_i) begin
            target_q <= target_i;
            regs_q <= target_regs_i;
            if (target_regs_i.track.band != BandL5) refused_q <= 1'b1;
            else state_q <= StateCheck;
          end
        end
        StateCheck: begin
          source_gen_q <= source_gen_i;
          if (!source_running_i || source_band_i != BandL1 ||
              32'(regs_q.handover.source) >= NumChannels) begin
            refused_q <= 1'b1;
            state_q   <= StateIdle;
          end else begin
            state_q <= StateCapture;
          end
        end
        StateCapture: if (cmd_gnt_i) state_q <= StateWait;
        StateWait: begin
          if (capture_valid_i) begin
            capture_q <= capture_i;
            sync_q <= sync_view_i;
            if (!capture_i.running || !sync_view_i.tracking) begin
              refused_q <= 1'b1;
              state_q   <= StateIdle;
            end else if (capture_i.epoch < 2) begin
              // Tracking may not have counted the wrap of the epoch field yet, so its
              // bit phase can be a wrap ahead. We capture the next epoch instead.
              state_q <= StateCapture;
            end else begin
              state_q <= StateEpoch;
            end
          end
        end
        StateEpoch: if (!epoch_busy && !epoch_start) state_q <= StatePhase;
        StatePhase: state_q <= StateSecondary;
        StateSecondary: if (!sec_start && sec_busy == '0) state_q <= StateStart;
        StateStart: if (cmd_gnt_i) state_q <= StateIdle;
        StateDrain: begin
          if (capture_valid_i) begin
            refused_q <= drain_refused_q;
            state_q   <= StateIdle;
          end
        end
        default: state_q <= StateIdle;
      endcase

      // Cancels. A start or stop of the source refuses the handover, one of the target
      // leaves it alone.
      if (state_q != StateIdle && state_q != StateDrain && (target_cmd || source_stop)) begin
        if (state_q == StateWait && !capture_valid_i) begin
          state_q <= StateDrain;
          drain_refused_q <= source_stop && !target_cmd;
        end else begin
          refused_q <= source_stop && !target_cmd;
          state_q   <= StateIdle;
        end
      end
    end
  end

  assign busy_o = (state_q != StateIdle);
  assign target_o = target_q;
  assign refused_o = refused_q;
  assign source_o = regs_q.handover.source;
  assign sync_chan_o = regs_q.handover.source;

  // Carrier frequency and rate at L5
  assign scale_start = (state_q == StateWait) && capture_valid_i && capture_i.running &&
      sync_view_i.tracking && capture_i.epoch >= 2;
  assign freq_offset = (CarrFreqW + 1)'(capture_i.carr_freq) -
      (CarrFreqW + 1)'($signed(band_if_i[BandL1]));

  lgn_aid_scale #(
      .Width(CarrFreqW + 1)
  ) u_scale_freq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(scale_start),
      .value_i(freq_offset),
      .valid_o(freq_valid),
      .value_o(freq_scaled)
  );

  lgn_aid_scale #(
      .Width(CarrRateW)
  ) u_scale_rate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(scale_start),
      .value_i(capture_i.carr_rate),
      .valid_o(rate_valid),
      .value_o(rate_scaled)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if_l5_q <= '0;
      carr_freq_q <= '0;
      carr_rate_q <= '0;
    end else begin
      if (scale_start) if_l5_q <= $signed(band_if_i[BandL5]);
      if (freq_valid) carr_freq_q <= if_l5_q + CarrFreqW'(freq_scaled);
      if (rate_valid) carr_rate_q <= rate_scaled;
    end
  end

  // Epoch phase of the source, from bit sync: (E - b) mod P
  assign epoch_start = scale_start;
  assign bit_period = (sync_view_i.bit_period == '0) ? BitPhaseW'(1) : sync_view_i.bit_period;

  lgn_serial_rem #(
      .DividendW(EpochW),
      .DivisorW (BitPhaseW)
  ) u_epoch_rem (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (epoch_start),
      .dividend_i(capture_i.epoch),
      .divisor_i (bit_period),
      .busy_o    (epoch_busy),
      .rem_o     (epoch_rem)
  );

  always_comb begin
    bit_offset = {1'b0, epoch_rem} - {1'b0, sync_q.bit_phase};
    if (bit_offset[BitPhaseW]) bit_offset = bit_offset + {1'b0, sync_q.bit_period};

    // A bank's sync flag is set by the first slip of a secondary search already, so a
    // secondary index counts only with the lock unit's declared sync
    have_phase = 1'b1;
    if (capture_q.pilot_sec_sync && sync_q.sec_sync) phase = capture_q.pilot_sec_index;
    else if (capture_q.data_sec_sync && sync_q.sec_sync) phase = capture_q.data_sec_index;
    else if (sync_q.bit_sync && sync_q.bit_period >= 2) phase = PhaseW'(bit_offset[BitPhaseW-1:0]);
    else begin
      phase = '0;
      have_phase = 1'b0;
    end
  end

  assign epoch_len = (regs_q.handover.epoch_len == '0) ? 4'd1 : regs_q.handover.epoch_len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_l5_q   <= '0;
      have_phase_q <= 1'b0;
      phase_done_q <= 1'b0;
    end else begin
      phase_done_q <= (state_q == StatePhase);
      if (state_q == StatePhase) begin
        phase_l5_q <= PhaseL5W'(phase) * PhaseL5W'(epoch_len) + PhaseL5W'(regs_q.handover.skip);
        have_phase_q <= have_phase;
      end
    end
  end

  // Secondary indices of the target's components: p_L5 mod SEC_LEN
  assign sec_start = phase_done_q;
  assign sec_len[0] = regs_q.track.data_sec_len;
  assign sec_len[1] = regs_q.track.pilot_sec_len;

  for (genvar k = 0; k < 2; k++) begin : g_sec
    logic [SecLenW-1:0] divisor;

    assign divisor = (sec_len[k] < 2) ? SecLenW'(1) : sec_len[k];

    lgn_serial_rem #(
        .DividendW(PhaseL5W),
        .DivisorW (SecLenW)
    ) u_sec_rem (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .start_i   (sec_start),
        .dividend_i(phase_l5_q),
        .divisor_i (divisor),
        .busy_o    (sec_busy[k]),
        .rem_o     (sec_rem[k])
    );

    assign sec_index[k] = SecIndexW'(sec_rem[k]);
  end

  // Commands: the capture to the source, then the target's start
  always_comb begin
    cmd_o = '0;
    if (state_q == StateCapture) begin
      cmd_o.op   = CmdCapture;
      cmd_o.chan = regs_q.handover.source;
      cmd_o.gen  = source_gen_q;
    end else begin
      cmd_o.op = CmdStart;
      cmd_o.chan = target_q;
      cmd_o.gen = regs_q.gen + 1'b1;
      cmd_o.start_index = capture_q.index + sample_index_t'(regs_q.handover.offset);
      cmd_o.carr_freq = carr_freq_q;
      cmd_o.carr_rate = carr_rate_q;
      cmd_o.code_freq = regs_q.start.code_freq;
      cmd_o.data = regs_q.start.data;
      cmd_o.pilot = regs_q.start.pilot;
      cmd_o.track = regs_q.track;
      if (have_phase_q) begin
        cmd_o.data.sec_index  = sec_index[0];
        cmd_o.pilot.sec_index = sec_index[1];
      end
    end
  end

  assign cmd_req_o = (state_q == StateCapture) || (state_q == StateStart);

  `LGN_ASSERT(a_start_after_wrap, cmd_gnt_i && cmd_o.op == CmdStart |-> capture_q.epoch >= 2)
  `LGN_ASSERT(a_scaled_first, state_q == StatePhase |-> !freq_valid && !rate_valid)
  `LGN_ASSERT(a_capture_expected, capture_valid_i |-> state_q == StateWait || state_q == StateDrain)
  `LGN_ASSERT(a_start_idle, start_i |-> state_q == StateIdle)
  `LGN_ASSERT(a_gnt_requested, cmd_gnt_i |-> cmd_req_o)
  `LGN_ASSERT(a_capture_source, capture_valid_i |-> capture_i.chan == regs_q.handover.source)
  `LGN_ASSERT_KNOWN(a_state_known, state_q)

endmodule
