// Sync and mode-machine state that the lock unit gives the loop engine.
// Sync events set the lock unit's bit sync and secondary corrections that
// wait for the channel's next NCO update, in host and adaptive operation
// alike, and mode events of adaptive channels set the mode-machine state for
// the gain-set check. False-lock steps of adaptive channels wait for the
// channel's next update with the loop enabled. A sync clear takes back the
// bit sync of the data
// component or the secondary sync of the pilot until the lock unit declares
// again. Only adaptive channels use the lock unit's bit sync, as the
// registers choose. Events of old generations, and events that meet a
// command of their channel, are dropped.
`include "lgn_assert.svh"

module lgn_track_sync
  import lgn_pkg::*;
  import lgn_track_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        sync_valid_i,
    input  sync_event_t sync_i,
    output logic        sync_ready_o,

    input logic        mode_valid_i,
    input mode_event_t mode_i,

    input logic       step_valid_i,
    input freq_step_t step_i,

    input logic             cmd_valid_i,
    input logic             cmd_start_i,
    input logic [AddrW-1:0] cmd_chan_i,

    input gen_t         [NumChannels-1:0] gen_i,
    input logic         [NumChannels-1:0] running_i,
    input logic         [NumChannels-1:0] adaptive_i,
    input track_start_t [NumChannels-1:0] start_row_i,

    input  logic                        corr_take_i,
    input  logic            [AddrW-1:0] corr_chan_i,
    output sec_correction_t             data_corr_o,
    output sec_correction_t             pilot_corr_o,

    input  logic             step_take_i,
    input  logic [AddrW-1:0] step_chan_i,
    output logic             step_wait_o,
    output logic             step_down_o,

    output logic [NumChannels-1:0] bit_sync_o,
    output logic [NumChannels-1:0][BitPeriodW-1:0] bit_phase_o,
    output logic [NumChannels-1:0] sec_clear_o,
    output chan_mode_e [NumChannels-1:0] mode_state_o
);

  // Reads by channel number see 2^AddrW entries, zero past the last channel
  localparam int unsigned Slots = 2 ** AddrW;

  logic [Slots-1:0] running_all;
  logic [Slots-1:0] adaptive_all;
  gen_t [Slots-1:0] gen_all;
  track_start_t [Slots-1:0] start_row_all;

  for (genvar c = 0; c < Slots; c++) begin : g_slot
    if (c < NumChannels) begin : g_channel
      assign running_all[c] = running_i[c];
      assign adaptive_all[c] = adaptive_i[c];
      assign gen_all[c] = gen_i[c];
      assign start_row_all[c] = start_row_i[c];
    end else begin : g_none
      assign running_all[c] = '0;
      assign adaptive_all[c] = '0;
      assign gen_all[c] = '0;
      assign start_row_all[c] = '0;
    end
  end

  // Event checks
  logic sync_ok, mode_ok, step_ok;
  logic [AddrW-1:0] sync_chan, mode_chan, step_chan;

  assign sync_chan = sync_i.chan[AddrW-1:0];
  assign mode_chan = mode_i.chan[AddrW-1:0];
  assign sync_ok = sync_valid_i && (32'(sync_i.chan) < NumChannels) && running_all[sync_chan] &&
      (gen_all[sync_chan] == sync_i.gen) && !(cmd_valid_i && cmd_chan_i == sync_chan);
  assign mode_ok = mode_valid_i && (32'(mode_i.chan) < NumChannels) && running_all[mode_chan] &&
      adaptive_all[mode_chan] && (gen_all[mode_chan] == mode_i.gen) &&
      !(cmd_valid_i && cmd_chan_i == mode_chan);
  assign step_chan = step_i.chan[AddrW-1:0];
  assign step_ok = step_valid_i && (32'(step_i.chan) < NumChannels) && running_all[step_chan] &&
      adaptive_all[step_chan] && (gen_all[step_chan] == step_i.gen) &&
      !(cmd_valid_i && cmd_chan_i == step_chan);
  assign sync_ready_o = 1'b1;

  // Waiting false-lock steps. A step of the cycle of a take waits for the
  // next update, because the take belongs to an update already in flight.
  logic [NumChannels-1:0] step_wait_q, step_down_q;
  logic [Slots-1:0] step_wait_all, step_down_all;

  for (genvar c = 0; c < Slots; c++) begin : g_step
    if (c < NumChannels) begin : g_channel
      assign step_wait_all[c] = step_wait_q[c];
      assign step_down_all[c] = step_down_q[c];
    end else begin : g_none
      assign step_wait_all[c] = 1'b0;
      assign step_down_all[c] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_wait_q <= '0;
      step_down_q <= '0;
    end else begin
      if (step_take_i) step_wait_q[step_chan_i] <= 1'b0;
      if (step_ok) begin
        step_wait_q[step_chan] <= 1'b1;
        step_down_q[step_chan] <= step_i.down;
      end
      if (cmd_valid_i && cmd_start_i) step_wait_q[cmd_chan_i] <= 1'b0;
    end
  end

  assign step_wait_o = step_wait_all[step_chan_i];
  assign step_down_o = step_down_all[step_chan_i];

  // Waiting corrections, [0] data and [1] pilot
  sec_correction_t [NumChannels-1:0][1:0] corr_q;
  sec_correction_t [Slots-1:0][1:0] corr_all;
  logic [SecIndexW-1:0] corr_base;
  sec_correction_t corr_next;
  logic [SecLenW-1:0] corr_len;
  logic [SecIndexW:0] amount_up;

  for (genvar c = 0; c < Slots; c++) begin : g_corr
    if (c < NumChannels) begin : g_channel
      assign corr_all[c] = corr_q[c];
    end else begin : g_none
      assign corr_all[c] = '0;
    end
  end

  always_comb begin
    corr_base = corr_all[sync_chan][sync_i.pilot].amount;
    if (corr_take_i && corr_chan_i == sync_chan) corr_base = '0;
    corr_len = sync_i.pilot ? start_row_all[sync_chan].pilot_sec_len
                            : start_row_all[sync_chan].data_sec_len;
    amount_up = (SecIndexW + 1)'(corr_base) + (SecIndexW + 1)'(1'b1);
    corr_next = '{valid: 1'b1, amount: corr_base};
    if (sync_i.kind == SyncSecSlip) begin
      corr_next.amount = (amount_up >= corr_len) ? '0 : amount_up[SecIndexW-1:0];
    end
  end

  // Rows
  logic [NumChannels-1:0] bit_sync_q, sec_clear_q;
  logic [NumChannels-1:0][BitPeriodW-1:0] bit_phase_q;
  chan_mode_e [NumChannels-1:0] mode_state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_q <= '0;
      bit_sync_q <= '0;
      sec_clear_q <= '0;
      bit_phase_q <= '0;
      for (int unsigned c = 0; c < NumChannels; c++) mode_state_q[c] <= ChanModeIdle;
    end else begin
      if (corr_take_i) corr_q[corr_chan_i] <= '0;
      if (sync_ok) begin
        case (sync_i.kind)
          SyncBit: begin
            bit_sync_q[sync_chan]  <= 1'b1;
            bit_phase_q[sync_chan] <= sync_i.bit_phase;
          end
          SyncClear: begin
            corr_q[sync_chan][sync_i.pilot] <= '0;
            if (sync_i.pilot) sec_clear_q[sync_chan] <= 1'b1;
            else bit_sync_q[sync_chan] <= 1'b0;
          end
          SyncSecDeclare: begin
            corr_q[sync_chan][sync_i.pilot] <= corr_next;
            if (sync_i.pilot) sec_clear_q[sync_chan] <= 1'b0;
          end
          SyncSecSlip: corr_q[sync_chan][sync_i.pilot] <= corr_next;
          default: ;
        endcase
      end
      if (mode_ok) mode_state_q[mode_chan] <= mode_i.mode;
      if (cmd_valid_i && cmd_start_i) begin
        corr_q[cmd_chan_i] <= '0;
        bit_sync_q[cmd_chan_i] <= 1'b0;
        bit_phase_q[cmd_chan_i] <= '0;
        sec_clear_q[cmd_chan_i] <= 1'b0;
        mode_state_q[cmd_chan_i] <= ChanModePullIn;
      end
    end
  end

  assign data_corr_o  = corr_all[corr_chan_i][0];
  assign pilot_corr_o = corr_all[corr_chan_i][1];
  assign bit_sync_o   = bit_sync_q;
  assign bit_phase_o  = bit_phase_q;
  assign sec_clear_o  = sec_clear_q;
  assign mode_state_o = mode_state_q;

  // Assertions
  `LGN_ASSERT_KNOWN(a_sync_valid_known, sync_valid_i)
  `LGN_ASSERT_KNOWN(a_mode_valid_known, mode_valid_i)
  `LGN_ASSERT(a_sync_known, sync_valid_i |-> !$isunknown(sync_i))
  `LGN_ASSERT(a_mode_known, mode_valid_i |-> !$isunknown(mode_i))
  `LGN_ASSERT_KNOWN(a_step_valid_known, step_valid_i)
  `LGN_ASSERT(a_step_known, step_valid_i |-> !$isunknown(step_i))
  `LGN_ASSERT(a_take_waiting, step_take_i |-> step_wait_o)
  `LGN_ASSERT(
      a_amount_below_length,
      sync_ok && sync_i.kind == SyncSecSlip && corr_len >= SecLenW'(2'd2) |-> SecLenW'(corr_next.amount) < corr_len)

endmodule
