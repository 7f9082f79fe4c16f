// Lock and quality unit. The epoch pipeline estimates C/N0 and finds bit and
// secondary sync, and the interval pipeline runs the lock detectors and the
// mode machine. Both serve their stream on a shared four-cycle grid with a
// state RAM each. The presence test follows the epoch results. This wrapper
// keeps the per-channel flags with the hold and presence states, the sticky
// events, the sync event queue and the outputs to the loop engine and gain unit.
`include "lgn_assert.svh"

module lgn_lock
  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import lgn_lock_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       epoch_valid_i,
    input epoch_obs_t epoch_obs_i,

    input logic          itv_valid_i,
    input interval_obs_t itv_obs_i,

    // Only the operation, channel, generation, the components of a start
    // and the secondary corrections of a command are used
    input logic      cmd_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input chan_cmd_t cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [NumChannels-1:0] adaptive_i,

    output logic        sync_valid_o,
    output sync_event_t sync_o,
    input  logic        sync_ready_i,

    output logic        mode_valid_o,
    output mode_event_t mode_o,

    output logic       step_valid_o,
    output freq_step_t step_o,

    output logic         gain_status_valid_o,
    output gain_status_t gain_status_o,

    input logic         hold_valid_i,
    input hold_result_t hold_i,

    output lock_flags_t [NumChannels-1:0] lock_flags_o,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output logic lock_event_o,
    output logic mode_change_o
);

  localparam int unsigned RoomW = $clog2(SyncQueueDepth + 1);

  // Service grid
  logic [1:0] grid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) grid_q <= '0;
    else grid_q <= grid_q + 2'd1;
  end

  // Settings
  lock_cfg_t cfg;
  logic [NumChannels-1:0][EpochLenW-1:0] epoch_len;
  logic [NumChannels-1:0] one, two_q, both;

  // Channel state
  chan_state_t [NumChannels-1:0] state_q;
  lock_events_t [NumChannels-1:0] events_q;

  // Reads by channel number see 2^AddrW entries, zero past the last channel
  localparam int unsigned Slots = 2 ** AddrW;
  chan_state_t [Slots-1:0] state_all;
  logic [Slots-1:0][EpochLenW-1:0] epoch_len_all;
  logic [Slots-1:0] adaptive_all;

  for (genvar c = 0; c < Slots; c++) begin : g_slot
    if (c < NumChannels) begin : g_channel
      assign state_all[c] = state_q[c];
      assign epoch_len_all[c] = epoch_len[c];
      assign adaptive_all[c] = adaptive_i[c];
    end else begin : g_none
      assign state_all[c] = '0;
      assign epoch_len_all[c] = '0;
      assign adaptive_all[c] = 1'b0;
    end
  end

  // Commands
  logic cmd_start, cmd_clear;
  logic [AddrW-1:0] cmd_chan;

  assign cmd_start = cmd_valid_i && (cmd_i.op == CmdStart);
  assign cmd_clear = cmd_valid_i && (cmd_i.op == CmdStart || cmd_i.op == CmdStop);
  assign cmd_chan  = cmd_i.chan[AddrW-1:0];

  // The meter takes both components of a channel started with both, unless
  // ONE is set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) two_q <= '0;
    else if (cmd_start) two_q[cmd_chan] <= cmd_i.track.data_on && cmd_i.track.pilot_on;
  end

  assign both = two_q & ~one;

  // Pipelines
  logic epoch_res_valid, itv_res_valid;
  epoch_result_t epoch_res;
  itv_result_t itv_res;
  logic sync_push;
  sync_event_t sync_push_event;
  logic [RoomW-1:0] sync_count;
  logic [RoomW-1:0] sync_room;
  logic time_req, time_valid;
  logic [AddrW-1:0] time_chan;
  logic [LockTimeW-1:0] time_value;

  assign sync_room = RoomW'(SyncQueueDepth) - sync_count;

  lgn_lock_epoch #(
      .NumChannels(NumChannels)
  ) u_epoch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grid_i        (grid_q),
      .obs_valid_i   (epoch_valid_i),
      .obs_i         (epoch_obs_i),
      .clear_valid_i (cmd_clear),
      .clear_chan_i  (cmd_chan),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_i         (cmd_i),
      .both_i        (both),
      .state_i       (state_q),
      .epoch_len_i   (epoch_len),
      .cfg_i         (cfg),
      .sync_room_i   (sync_room),
      .sync_push_o   (sync_push),
      .sync_event_o  (sync_push_event),
      .result_valid_o(epoch_res_valid),
      .result_o      (epoch_res)
  );

  lgn_mode #(
      .NumChannels(NumChannels)
  ) u_mode (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grid_i        (grid_q),
      .obs_valid_i   (itv_valid_i),
      .obs_i         (itv_obs_i),
      .clear_valid_i (cmd_clear),
      .clear_chan_i  (cmd_chan),
      .state_i       (state_q),
      .epoch_len_i   (epoch_len),
      .cfg_i         (cfg),
      .time_req_i    (time_req),
      .time_chan_i   (time_chan),
      .time_valid_o  (time_valid),
      .time_o        (time_value),
      .result_valid_o(itv_res_valid),
      .result_o      (itv_res)
  );

  // Results are written only while the generation still matches
  logic epoch_take, itv_take;
  logic [AddrW-1:0] epoch_chan, itv_chan;

  assign epoch_chan = epoch_res.chan[AddrW-1:0];
  assign itv_chan = itv_res.chan[AddrW-1:0];
  assign epoch_take = epoch_res_valid && state_all[epoch_chan].running &&
                      (state_all[epoch_chan].gen == epoch_res.gen) &&
                      !(cmd_clear && cmd_chan == epoch_chan);
  assign itv_take = itv_res_valid && state_all[itv_chan].running &&
                    (state_all[itv_chan].gen == itv_res.gen) &&
                    !(cmd_clear && cmd_chan == itv_chan);

  // Signal presence
  logic presence_valid, presence_absent, presence_take;
  /* verilator lint_off UNUSEDSIGNAL */
  chan_t presence_chan_full;
  /* verilator lint_on UNUSEDSIGNAL */
  gen_t presence_gen;
  logic [AddrW-1:0] presence_chan;

  lgn_lock_presence #(
      .NumChannels(NumChannels)
  ) u_presence (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (epoch_take),
      .chan_i         (epoch_res.chan),
      .gen_i          (epoch_res.gen),
      .power_i        (epoch_res.power),
      .noise_i        (epoch_res.noise),
      .epoch_len_i    (epoch_len_all[epoch_chan]),
      .clear_valid_i  (cmd_clear),
      .clear_chan_i   (cmd_chan),
      .state_i        (state_q),
      .cfg_i          (cfg),
      .update_valid_o (presence_valid),
      .update_chan_o  (presence_chan_full),
      .update_gen_o   (presence_gen),
      .update_absent_o(presence_absent)
  );

  assign presence_chan = presence_chan_full[AddrW-1:0];
  assign presence_take = presence_valid && state_all[presence_chan].running &&
                         (state_all[presence_chan].gen == presence_gen) && !(cmd_clear && cmd_chan == presence_chan);

  // Hold results of the current generation. A transition of the same cycle
  // wins, because the result was solved for the state being left.
  logic hold_take;
  logic [AddrW-1:0] hold_chan;

  assign hold_chan = hold_i.chan[AddrW-1:0];
  assign hold_take = hold_valid_i && 32'(hold_i.chan) < NumChannels && state_all[hold_chan].running &&
                     (state_all[hold_chan].gen == hold_i.gen) && !(cmd_clear && cmd_chan == hold_chan) &&
                     !(itv_take && itv_res.mode_change && itv_chan == hold_chan);

  // Events of this cycle
  lock_events_t epoch_events, itv_events;
  chan_mode_e itv_mode_old;

  assign itv_mode_old = state_all[itv_chan].mode;

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    chan_state_t old;
    old = state_all[epoch_chan];
    epoch_events = '0;
    epoch_events[EvBitSync] = epoch_take && epoch_res.bit_sync && !old.bit_sync;
    epoch_events[EvSecSync] = epoch_take && epoch_res.sec_sync && !old.sec_sync;
    epoch_events[EvSecWrap] = epoch_take && epoch_res.sec_wrap;
  end

  always_comb begin
    chan_state_t old;
    old = state_all[itv_chan];
    itv_events = '0;
    itv_events[EvLockOn] = itv_take && itv_res.phase_lock && !old.phase_lock;
    itv_events[EvLockOff] = itv_take && !itv_res.phase_lock && old.phase_lock;
    itv_events[EvFalseLock] = itv_take && ((itv_res.false_lock && !old.false_lock) || itv_res.fl_step);
    itv_events[EvSlip] = itv_take && itv_res.slip;
    itv_events[EvModeChange] = itv_take && itv_res.mode_change;
    itv_events[EvLost] = itv_take && itv_res.mode_change && (itv_res.mode == ChanModeLost);
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Channel state and sticky events
  logic events_clear;
  logic [AddrW-1:0] events_clear_chan;
  lock_events_t events_clear_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= '0;
      events_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        lock_events_t next;
        next = events_q[c];
        if (events_clear && events_clear_chan == AddrW'(c)) next = next & ~events_clear_mask;
        if (epoch_chan == AddrW'(c)) next = next | epoch_events;
        if (itv_chan == AddrW'(c)) next = next | itv_events;
        events_q[c] <= next;
      end

      if (epoch_take) begin
        state_q[epoch_chan].cn0_valid <= epoch_res.cn0_valid;
        state_q[epoch_chan].cn0 <= epoch_res.cn0;
        state_q[epoch_chan].restart <= 1'b0;
        if (epoch_res.bit_sync && !state_all[epoch_chan].bit_sync) begin
          state_q[epoch_chan].bit_sync  <= 1'b1;
          state_q[epoch_chan].bit_phase <= epoch_res.bit_phase;
        end
        if (epoch_res.sec_sync) state_q[epoch_chan].sec_sync <= 1'b1;
        state_q[epoch_chan].noise <= epoch_res.noise;

        // A cleared sync ends the request of the mode machine
        if (epoch_res.sync_clear) begin
          state_q[epoch_chan].bit_sync <= 1'b0;
          state_q[epoch_chan].sec_sync <= 1'b0;
          state_q[epoch_chan].sync_reset <= 1'b0;
        end
      end

      if (hold_take) state_q[hold_chan].hold <= hold_i.ok ? HoldPass : HoldFail;

      if (presence_take) begin
        state_q[presence_chan].presence_known <= 1'b1;
        state_q[presence_chan].absent <= presence_absent;
      end

      if (itv_take) begin
        state_q[itv_chan].phase_lock <= itv_res.phase_lock;
        state_q[itv_chan].false_lock <= itv_res.false_lock;
        state_q[itv_chan].fl_strong <= itv_res.fl_strong;
        state_q[itv_chan].mode <= itv_res.mode;
        if (itv_res.sync_reset) state_q[itv_chan].sync_reset <= 1'b1;
        if (itv_res.mode_change) state_q[itv_chan].hold <= HoldUnknown;
      end

      // A start or stop clears the row and wins over results of the same cycle
      if (cmd_clear) begin
        state_q[cmd_chan] <= '{
            running: cmd_start,
            adaptive: cmd_start && adaptive_all[cmd_chan],
            gen: cmd_i.gen,
            restart: cmd_start,
            mode: (cmd_start && adaptive_all[cmd_chan]) ? ChanModePullIn : ChanModeIdle,
            hold: HoldUnknown,
            default: '0
        };
      end
    end
  end

  // Sync event queue
  sync_event_t sync_head;
  logic sync_empty, sync_full, sync_overflow;

  lgn_fifo #(
      .Width($bits(sync_event_t)),
      .Depth(SyncQueueDepth)
  ) u_sync_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (sync_push),
      .data_i    (sync_push_event),
      .pop_i     (sync_ready_i && !sync_empty),
      .data_o    (sync_head),
      .empty_o   (sync_empty),
      .full_o    (sync_full),
      .overflow_o(sync_overflow),
      .count_o   (sync_count)
  );

  assign sync_valid_o = !sync_empty;
  assign sync_o = sync_head;

  // Gain status, mode events and interrupt pulses
  logic gain_valid_q, mode_valid_q, step_valid_q, itv_status_q, lock_event_q, mode_change_q;
  gain_status_t gain_q;
  mode_event_t mode_q;
  freq_step_t step_q;
  gain_status_t itv_status_hold_q;
  logic itv_status_d_valid;

  // Besides transitions, an interval sends a status when either false-lock
  // flag or the presence state has changed since the channel's previous interval
  logic [NumChannels-1:0] absent_itv_q;
  logic [Slots-1:0] absent_itv_all;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) absent_itv_q <= '0;
    else begin
      if (itv_take) absent_itv_q[itv_chan] <= state_all[itv_chan].absent;
      if (cmd_clear) absent_itv_q[cmd_chan] <= 1'b0;
    end
  end

  assign itv_status_d_valid = itv_take && state_all[itv_chan].adaptive &&
                              (itv_res.mode_change || (itv_res.false_lock != state_all[itv_chan].false_lock) ||
                               (itv_res.fl_strong != state_all[itv_chan].fl_strong) ||
                               (state_all[itv_chan].absent != absent_itv_all[itv_chan]));

  // Last epoch view of each channel, for statuses sent on a transition
  logic [NumChannels-1:0] view_pilot_q, view_synced_q, view_aid_q;
  logic [NumChannels-1:0][PeriodW-1:0] view_period_q;
  logic [Slots-1:0] view_pilot_all, view_synced_all, view_aid_all;
  logic [Slots-1:0][PeriodW-1:0] view_period_all;

  for (genvar c = 0; c < Slots; c++) begin : g_view
    if (c < NumChannels) begin : g_channel
      assign absent_itv_all[c] = absent_itv_q[c];
      assign view_pilot_all[c] = view_pilot_q[c];
      assign view_synced_all[c] = view_synced_q[c];
      assign view_aid_all[c] = view_aid_q[c];
      assign view_period_all[c] = view_period_q[c];
    end else begin : g_none
      assign absent_itv_all[c] = 1'b0;
      assign view_pilot_all[c] = 1'b0;
      assign view_synced_all[c] = 1'b0;
      assign view_aid_all[c] = 1'b0;
      assign view_period_all[c] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_pilot_q  <= '0;
      view_synced_q <= '0;
      view_aid_q    <= '0;
      view_period_q <= '0;
    end else if (epoch_take) begin
      view_pilot_q[epoch_chan]  <= epoch_res.pilot;
      view_synced_q[epoch_chan] <= epoch_res.synced;
      view_aid_q[epoch_chan]    <= epoch_res.aid_on;
      view_period_q[epoch_chan] <= epoch_res.period;
    end
  end

  // Epoch statuses leave on grid 2 and transition statuses a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_valid_q <= 1'b0;
      gain_q <= '0;
      mode_valid_q <= 1'b0;
      mode_q <= '0;
      step_valid_q <= 1'b0;
      step_q <= '0;
      itv_status_q <= 1'b0;
      itv_status_hold_q <= '0;
      lock_event_q <= 1'b0;
      mode_change_q <= 1'b0;
    end else begin
      gain_valid_q <= 1'b0;
      if (epoch_take && state_all[epoch_chan].adaptive) begin
        gain_valid_q <= 1'b1;
        gain_q <= '{
            chan: epoch_res.chan,
            gen: epoch_res.gen,
            mode: (itv_take && itv_chan == epoch_chan) ? itv_res.mode : state_all[epoch_chan].mode,
            restart: state_all[epoch_chan].restart,
            cn0: epoch_res.cn0_valid ? epoch_res.cn0 : '0,
            pilot: epoch_res.pilot,
            synced: epoch_res.synced,
            period: epoch_res.period,
            aid_on: epoch_res.aid_on,
            absent: (presence_take && presence_chan == epoch_chan) ? presence_absent : state_all[epoch_chan].absent,
            false_lock: (itv_take && itv_chan == epoch_chan) ? itv_res.false_lock : state_all[epoch_chan].false_lock,
            fl_strong: (itv_take && itv_chan == epoch_chan) ? itv_res.fl_strong : state_all[epoch_chan].fl_strong
        };
      end else if (itv_status_q) begin
        gain_valid_q <= 1'b1;
        gain_q <= itv_status_hold_q;
      end

      itv_status_q <= itv_status_d_valid;
      if (itv_status_d_valid) begin
        itv_status_hold_q <= '{
            chan: itv_res.chan,
            gen: itv_res.gen,
            mode: itv_res.mode,
            restart: 1'b0,
            cn0: state_all[itv_chan].cn0_valid ? state_all[itv_chan].cn0 : '0,
            pilot: view_pilot_all[itv_chan],
            synced: view_synced_all[itv_chan],
            period: view_period_all[itv_chan],
            aid_on: view_aid_all[itv_chan],
            absent: state_all[itv_chan].absent,
            false_lock: itv_res.false_lock,
            fl_strong: itv_res.fl_strong
        };
      end

      mode_valid_q <= itv_take && itv_res.mode_change;
      if (itv_take && itv_res.mode_change) mode_q <= '{chan: itv_res.chan, gen: itv_res.gen, mode: itv_res.mode};

      step_valid_q <= itv_take && itv_res.fl_step;
      if (itv_take && itv_res.fl_step) step_q <= '{chan: itv_res.chan, gen: itv_res.gen, down: itv_res.step_down};

      lock_event_q <= |((epoch_events | itv_events) & NumEvents'(cfg.irq_en[5:0]));
      mode_change_q <= cfg.irq_en[8] && itv_events[EvModeChange];
    end
  end

  assign gain_status_valid_o = gain_valid_q;
  assign gain_status_o = gain_q;
  assign mode_valid_o = mode_valid_q;
  assign mode_o = mode_q;
  assign step_valid_o = step_valid_q;
  assign step_o = step_q;
  assign lock_event_o = lock_event_q;
  assign mode_change_o = mode_change_q;

  // Flags for the lock status word
  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      lock_flags_o[c] = '{
          phase_lock: state_q[c].phase_lock,
          false_lock: state_q[c].false_lock,
          bit_sync: state_q[c].bit_sync,
          sec_sync: state_q[c].sec_sync,
          mode: state_q[c].mode,
          cn0: state_q[c].cn0_valid ? state_q[c].cn0 : '0
      };
    end
  end

  // Registers
  lgn_lock_regs #(
      .NumChannels(NumChannels)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .cfg_o          (cfg),
      .epoch_len_o    (epoch_len),
      .one_o          (one),
      .state_i        (state_q),
      .events_i       (events_q),
      .events_clear_o (events_clear),
      .events_chan_o  (events_clear_chan),
      .events_mask_o  (events_clear_mask),
      .time_req_o     (time_req),
      .time_chan_o    (time_chan),
      .time_valid_i   (time_valid),
      .time_i         (time_value)
  );

  // Assertions
  `LGN_ASSERT_NEVER(a_sync_overflow, sync_overflow)
  `LGN_ASSERT_NEVER(a_sync_full_push, sync_full && sync_push && !sync_ready_i)
  `LGN_ASSERT(a_epoch_rate, epoch_valid_i |=> !epoch_valid_i ##1 !epoch_valid_i ##1 !epoch_valid_i)
  `LGN_ASSERT(a_itv_rate, itv_valid_i |=> !itv_valid_i ##1 !itv_valid_i ##1 !itv_valid_i)
  `LGN_ASSERT(a_hold_rate, hold_valid_i |=> !hold_valid_i ##1 !hold_valid_i ##1 !hold_valid_i)
  `LGN_ASSERT_STABLE(a_sync_stable, sync_valid_o, sync_ready_i, sync_o)
  `LGN_ASSERT_NEVER(a_status_clash, epoch_take && state_all[epoch_chan].adaptive && itv_status_q)
  `LGN_ASSERT_NEVER(a_lost_final, itv_take && itv_mode_old == ChanModeLost && itv_res.mode != ChanModeLost)
  `LGN_ASSERT_KNOWN(a_outputs_known, {sync_valid_o, mode_valid_o, step_valid_o, gain_status_valid_o,
                                      lock_event_o, mode_change_o})
  `LGN_ASSERT(a_step_adaptive, itv_take && itv_res.fl_step |-> state_all[itv_chan].adaptive)

endmodule
