// Gain unit. Each channel raises a request flag when its C/N0, mode, sync or
// aided jerk calls for a new gain set, and one shared micro-sequenced
// datapath serves the flags in round-robin order. A finished set goes to the
// pending slot of tracking only if the channel's generation and mode are
// still those the solve started from.
`include "lgn_assert.svh"

module lgn_gain
  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import lgn_gain_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels),
    // Per-channel arrays take a power of two of entries, so that every read by
    // a channel index is defined. The entries past NumChannels stay at reset.
    localparam int unsigned NumSlots = 2 ** AddrW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         status_valid_i,
    input gain_status_t status_i,

    input logic      cmd_valid_i,
    input chan_cmd_t cmd_i,

    input logic      jerk_valid_i,
    input aid_jerk_t jerk_i,

    output logic         result_valid_o,
    output gain_result_t result_o,
    input  logic         result_ready_i,

    output logic         hold_valid_o,
    output hold_result_t hold_o,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output logic limit_o
);

  localparam int unsigned BusyW = 24;

  // Registers
  gain_cfg_t cfg;
  coef_table_t coef;
  logic [NumSlots-1:0] host;
  logic [NumSlots-1:0] kalman;
  logic [NumSlots-1:0][EpochMsW-1:0] epoch_ms;
  logic cfg_write, flag_clear;
  logic [1:0] flag_clear_bits;
  logic [AddrW-1:0] view_chan;
  chan_view_t view;
  logic solve_count, drop_count, limit_count;
  logic [BusyW-1:0] busy_cycles_q;

  lgn_gain_regs #(
      .NumChannels(NumChannels)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reg_req_i        (reg_req_i),
      .reg_rsp_o        (reg_rsp_o),
      .cfg_o            (cfg),
      .coef_o           (coef),
      .host_o           (host),
      .kalman_o         (kalman),
      .epoch_ms_o       (epoch_ms),
      .cfg_write_o      (cfg_write),
      .view_chan_o      (view_chan),
      .view_i           (view),
      .flag_clear_o     (flag_clear),
      .flag_clear_bits_o(flag_clear_bits),
      .solve_count_i    (solve_count),
      .drop_count_i     (drop_count),
      .limit_count_i    (limit_count),
      .busy_cycles_i    (busy_cycles_q)
  );

  // Input stage. A start or stop in the cycle an input is captured drops that
  // input, so the command acts after it.
  logic status_valid_q, jerk_valid_q;
  gain_status_t status_q;
  aid_jerk_t jerk_q;
  logic cmd_chan_op;

  assign cmd_chan_op = cmd_valid_i && (cmd_i.op == CmdStart || cmd_i.op == CmdStop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_q <= 1'b0;
      jerk_valid_q <= 1'b0;
      status_q <= '0;
      jerk_q <= '0;
    end else begin
      status_valid_q <= status_valid_i && !(cmd_chan_op && cmd_i.chan == status_i.chan) &&
                        32'(status_i.chan) < NumChannels;
      jerk_valid_q <= jerk_valid_i && !(cmd_chan_op && cmd_i.chan == jerk_i.chan) &&
                      32'(jerk_i.chan) < NumChannels;
      if (status_valid_i) status_q <= status_i;
      if (jerk_valid_i) jerk_q <= jerk_i;
    end
  end

  // Channel state
  logic [NumSlots-1:0] active_q, seen_q, pilot_q, synced_q, aid_on_q, set_valid_q;
  logic [NumSlots-1:0] level_valid_q, jerk_held_q, req_q, row_check_q;
  logic [NumSlots-1:0] limit_flag_q, drop_flag_q, absent_q, false_lock_q, fl_strong_q, hold_q;
  gen_t [NumSlots-1:0] gen_q;
  band_e [NumSlots-1:0] band_q;
  chan_mode_e [NumSlots-1:0] mode_q, set_mode_q;
  logic [NumSlots-1:0][PeriodW-1:0] period_q;
  logic [NumSlots-1:0][Cn0W-1:0] cn0_q, cn0_set_q;
  logic [NumSlots-1:0][IntervalW-1:0] t_cur_q;
  logic [NumSlots-1:0][LevelW-1:0] level_q;
  logic [NumSlots-1:0][JerkW-1:0] aided_jerk_q;
  logic [NumSlots-1:0][IterW-1:0] iter_q;
  logic [NumSlots-1:0][HzW-1:0] bn_q;
  real_word_t [NumSlots-1:0] qa_q;

  function automatic logic quiet_mode(chan_mode_e mode);
    return mode == ChanModeIdle;
  endfunction

  // Status trigger for the addressed channel
  logic [AddrW-1:0] status_chan, jerk_chan;
  logic status_ok, status_trigger, aid_trigger, jerk_ok, jerk_trigger;
  logic [Cn0W:0] cn0_diff;

  assign status_chan = status_q.chan[AddrW-1:0];
  assign jerk_chan = jerk_q.chan[AddrW-1:0];

  always_comb begin
    logic [Cn0W:0] now, last;
    now = {1'b0, status_q.cn0};
    last = {1'b0, cn0_set_q[status_chan]};
    cn0_diff = (now >= last) ? now - last : last - now;
    status_ok = status_valid_q && active_q[status_chan] && status_q.gen == gen_q[status_chan];
    status_trigger = status_q.restart || !seen_q[status_chan] ||
                     status_q.mode != mode_q[status_chan] ||
                     status_q.synced != synced_q[status_chan] ||
                     status_q.period != period_q[status_chan] || !set_valid_q[status_chan] ||
                     status_q.absent != absent_q[status_chan] ||
                     status_q.false_lock != false_lock_q[status_chan] ||
                     status_q.fl_strong != fl_strong_q[status_chan] ||
                     cn0_diff > {1'b0, cfg.cn0_step};
    aid_trigger = status_q.aid_on != aid_on_q[status_chan] &&
                  (status_q.mode == ChanModeAdaptive || status_q.mode == ChanModeFallback);
    jerk_ok = jerk_valid_q && active_q[jerk_chan];
    jerk_trigger = mode_q[jerk_chan] == ChanModeAdaptive || mode_q[jerk_chan] == ChanModeFallback;
  end

  // Dispatch: round-robin pick, registered, then the solve starts
  logic pick_valid_q;
  logic [AddrW-1:0] pick_q, last_q;
  logic seq_idle, start, pick_found;
  logic [AddrW-1:0] pick_next;
  // A configuration write triggers one cycle later, when its host bit is in
  // place
  logic cfg_write_q;
  logic [AddrW-1:0] cfg_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_write_q <= 1'b0;
      cfg_chan_q <= '0;
    end else begin
      cfg_write_q <= cfg_write;
      if (cfg_write) cfg_chan_q <= view_chan;
    end
  end

  // Requests after last_q fill the lower half of the order and the others the
  // upper half, and a tree of pairs finds the first. A scan from last_q, as
  // the order reads, was built as a chain of 64 steps.
  always_comb begin
    logic [2*NumSlots-1:0] order, found;
    logic [2*NumSlots-1:0][AddrW:0] index;
    for (int unsigned c = 0; c < NumSlots; c++) begin
      order[c] = req_q[c] && c > 32'(last_q) && c < NumChannels;
      order[NumSlots+c] = req_q[c] && c <= 32'(last_q) && c + NumChannels > 32'(last_q);
    end
    found = order;
    for (int unsigned k = 0; k < 2 * NumSlots; k++) index[k] = (AddrW + 1)'(k);
    for (int unsigned width = 2 * NumSlots; width > 1; width = width / 2) begin
      for (int unsigned k = 0; k < width / 2; k++) begin
        index[k] = found[2*k+1] && !found[2*k] ? index[2*k+1] : index[2*k];
        found[k] = found[2*k] || found[2*k+1];
      end
    end
    pick_found = found[0];
    pick_next = index[0][AddrW-1:0];
  end

  assign start = pick_valid_q && req_q[pick_q] && seq_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_q <= '0;
      last_q <= AddrW'(NumChannels - 1);
    end else begin
      pick_valid_q <= seq_idle && !pick_valid_q && pick_found;
      if (seq_idle && !pick_valid_q) pick_q <= pick_next;
      if (start) last_q <= pick_q;
    end
  end

  solve_ctx_t ctx;
  chan_mode_e pick_mode;
  logic start_mode;

  assign pick_mode = seen_q[pick_q] ? mode_q[pick_q] : ChanModePullIn;
  assign start_mode = pick_mode == ChanModePllStart || pick_mode == ChanModeReentry;

  always_comb begin
    ctx = '0;
    ctx.chan = chan_t'(pick_q);
    ctx.gen = gen_q[pick_q];
    ctx.mode = pick_mode;
    ctx.cn0 = cn0_q[pick_q];
    ctx.pilot = pilot_q[pick_q];
    ctx.seen = seen_q[pick_q];
    ctx.synced = synced_q[pick_q];
    ctx.period = period_q[pick_q];
    ctx.band = band_q[pick_q];
    ctx.epoch_ms = (epoch_ms[pick_q] == '0) ? EpochMsW'(1) : epoch_ms[pick_q];
    ctx.kalman = start_mode ? cfg.start_kalman : kalman[pick_q];
    ctx.row_check = row_check_q[pick_q];
    ctx.t_prev = t_cur_q[pick_q];
    ctx.jerk = (aid_on_q[pick_q] && jerk_held_q[pick_q]) ? aided_jerk_q[pick_q] : cfg.jerk;
    ctx.level_valid = level_valid_q[pick_q];
    ctx.level = level_q[pick_q];
    ctx.absent = absent_q[pick_q];
    ctx.false_lock = false_lock_q[pick_q];
    ctx.fl_strong = fl_strong_q[pick_q];
  end

  // Datapath
  logic emit_valid, emit_accept, emit_keep, seq_done, seq_limit, t_moved;
  logic [AddrW-1:0] emit_chan;
  gain_set_t emit_set;
  solve_done_t emit_info;
  logic [NumSlots-1:0] in_flight_q;
  logic result_valid_q;
  gain_result_t result_q;

  lgn_gain_seq u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .ctx_i       (ctx),
      .idle_o      (seq_idle),
      .cfg_i       (cfg),
      .coef_i      (coef),
      .emit_valid_o(emit_valid),
      .emit_set_o  (emit_set),
      .emit_info_o (emit_info),
      .emit_ready_i(emit_accept),
      .done_o      (seq_done),
      .limit_o     (seq_limit)
  );

  assign emit_chan = emit_info.chan[AddrW-1:0];
  // A set from a level check asks for no further check, which bounds the
  // chain when the hysteresis is set to zero
  assign t_moved = emit_accept && emit_keep && emit_info.mode == ChanModeAdaptive &&
                   !emit_info.row_check && emit_info.t != t_cur_q[emit_chan];
  assign emit_accept = emit_valid && (!result_valid_q || result_ready_i);
  assign emit_keep = active_q[emit_chan] && gen_q[emit_chan] == emit_info.gen &&
                     (seen_q[emit_chan] ? mode_q[emit_chan] : ChanModePullIn) == emit_info.mode;

  // Result register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_q <= '0;
    end else begin
      if (result_valid_q && result_ready_i) result_valid_q <= 1'b0;
      if (emit_accept && emit_keep) begin
        result_valid_q <= 1'b1;
        result_q.chan <= emit_info.chan;
        result_q.gen <= emit_info.gen;
        result_q.mode <= emit_info.mode;
        result_q.set <= emit_set;
        if (emit_info.mode != ChanModeLost) begin
          result_q.set.dp <= cfg.dll_prop;
          result_q.set.di <= cfg.dll_int;
        end
        result_q.bn <= emit_info.bn;
        result_q.limit <= emit_info.limit;
      end
    end
  end

  // Hold result, in the cycle of the generation and mode check
  assign hold_valid_o = emit_accept && emit_keep && emit_info.hold_valid;
  assign hold_o = '{chan: emit_info.chan, gen: emit_info.gen, ok: emit_info.hold_ok};

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;
  assign limit_o = seq_limit;

  // Channel state updates. Within a cycle the dispatch clears a flag first,
  // then inputs and the solve outcome apply, and a command acts last.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      seen_q <= '0;
      pilot_q <= '0;
      synced_q <= '0;
      aid_on_q <= '0;
      set_valid_q <= '0;
      level_valid_q <= '0;
      jerk_held_q <= '0;
      req_q <= '0;
      row_check_q <= '0;
      limit_flag_q <= '0;
      drop_flag_q <= '0;
      absent_q <= '0;
      false_lock_q <= '0;
      fl_strong_q <= '0;
      hold_q <= '0;
      in_flight_q <= '0;
      gen_q <= '0;
      band_q <= '{default: BandL1};
      mode_q <= '{default: ChanModeIdle};
      set_mode_q <= '{default: ChanModeIdle};
      period_q <= '0;
      cn0_q <= '0;
      cn0_set_q <= '0;
      t_cur_q <= '0;
      level_q <= '0;
      aided_jerk_q <= '0;
      iter_q <= '0;
      bn_q <= '0;
      qa_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        logic enabled;
        enabled = cfg.enable && !host[c];

        // A channel under host control, or a disabled unit, keeps no request
        if (!enabled) req_q[c] <= 1'b0;

        // Dispatch
        if (start && 32'(pick_q) == c) begin
          req_q[c] <= 1'b0;
          row_check_q[c] <= 1'b0;
          in_flight_q[c] <= 1'b1;
        end
        if (seq_done && 32'(emit_info.chan) == c) in_flight_q[c] <= 1'b0;

        // A new T moves q_a, so the level is checked again. The check sends a
        // set only if the level moves, and any other trigger turns it into a
        // full solve.
        if (t_moved && 32'(emit_chan) == c && enabled) begin
          req_q[c] <= 1'b1;
          if (!req_q[c]) row_check_q[c] <= 1'b1;
        end

        // Status word
        if (status_ok && 32'(status_chan) == c) begin
          seen_q[c] <= 1'b1;
          mode_q[c] <= status_q.mode;
          pilot_q[c] <= status_q.pilot;
          synced_q[c] <= status_q.synced;
          period_q[c] <= status_q.period;
          cn0_q[c] <= status_q.cn0;
          aid_on_q[c] <= status_q.aid_on;
          absent_q[c] <= status_q.absent;
          false_lock_q[c] <= status_q.false_lock;
          fl_strong_q[c] <= status_q.fl_strong;
          if (status_q.restart) begin
            set_valid_q[c] <= 1'b0;
            level_valid_q[c] <= 1'b0;
            jerk_held_q[c] <= 1'b0;
            t_cur_q[c] <= IntervalW'(1);
          end
          if (quiet_mode(status_q.mode)) begin
            req_q[c] <= 1'b0;
          end else if (status_trigger && enabled) begin
            req_q[c] <= 1'b1;
            row_check_q[c] <= 1'b0;
          end else if (aid_trigger && enabled) begin
            req_q[c] <= 1'b1;
            if (!req_q[c] || (start && 32'(pick_q) == c)) row_check_q[c] <= 1'b1;
          end
        end

        // Aided jerk. It makes the request a level check when nothing else
        // is waiting or arriving for the channel.
        if (jerk_ok && 32'(jerk_chan) == c) begin
          aided_jerk_q[c] <= jerk_q.jerk;
          jerk_held_q[c] <= 1'b1;
          if (jerk_trigger && enabled) begin
            req_q[c] <= 1'b1;
            if ((!req_q[c] || (start && 32'(pick_q) == c)) &&
                !(status_ok && 32'(status_chan) == c && status_trigger)) begin
              row_check_q[c] <= 1'b1;
            end
          end
        end

        // Configuration write
        if (cfg_write_q && 32'(cfg_chan_q) == c && active_q[c] && enabled &&
            !quiet_mode(mode_q[c])) begin
          req_q[c] <= 1'b1;
          row_check_q[c] <= 1'b0;
        end

        // Solve outcome
        if (emit_accept && 32'(emit_chan) == c) begin
          if (emit_keep) begin
            set_valid_q[c] <= 1'b1;
            cn0_set_q[c] <= emit_info.cn0;
            t_cur_q[c] <= emit_info.t;
            set_mode_q[c] <= emit_info.mode;
            bn_q[c] <= emit_info.bn;
            if (emit_info.level_valid) begin
              level_valid_q[c] <= 1'b1;
              level_q[c] <= emit_info.level;
              qa_q[c] <= emit_info.qa;
            end
            if (emit_info.kalman) iter_q[c] <= emit_info.iterations;
            if (emit_info.hold_valid) hold_q[c] <= emit_info.hold_ok;
          end else begin
            drop_flag_q[c] <= 1'b1;
          end
        end
        if (seq_limit && 32'(emit_info.chan) == c) limit_flag_q[c] <= 1'b1;

        // Flags
        if (flag_clear && 32'(view_chan) == c) begin
          if (flag_clear_bits[0]) limit_flag_q[c] <= 1'b0;
          if (flag_clear_bits[1]) drop_flag_q[c] <= 1'b0;
        end

        // Commands act last
        if (cmd_chan_op && 32'(cmd_i.chan) == c) begin
          gen_q[c] <= cmd_i.gen;
          seen_q[c] <= 1'b0;
          set_valid_q[c] <= 1'b0;
          level_valid_q[c] <= 1'b0;
          jerk_held_q[c] <= 1'b0;
          synced_q[c] <= 1'b0;
          period_q[c] <= '0;
          absent_q[c] <= 1'b0;
          false_lock_q[c] <= 1'b0;
          fl_strong_q[c] <= 1'b0;
          cn0_q[c] <= '0;
          t_cur_q[c] <= IntervalW'(1);
          row_check_q[c] <= 1'b0;
          if (cmd_i.op == CmdStart) begin
            active_q[c] <= 1'b1;
            band_q[c] <= cmd_i.track.band;
            mode_q[c] <= ChanModePullIn;
            req_q[c] <= enabled;
          end else begin
            active_q[c] <= 1'b0;
            mode_q[c] <= ChanModeIdle;
            req_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  // Counters and the busy period
  logic busy;
  logic [BusyW-1:0] busy_count_q;

  assign busy = (|req_q) || !seq_idle || result_valid_q || pick_valid_q;
  assign solve_count = seq_done;
  assign drop_count = emit_accept && !emit_keep;
  assign limit_count = seq_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_count_q <= '0;
      busy_cycles_q <= '0;
    end else if (busy) begin
      if (busy_count_q != '1) busy_count_q <= busy_count_q + 1'b1;
    end else if (busy_count_q != '0) begin
      busy_cycles_q <= busy_count_q;
      busy_count_q <= '0;
    end
  end

  // Register view of one channel
  always_comb begin
    view = '0;
    view.t = t_cur_q[view_chan];
    view.mode = set_mode_q[view_chan];
    view.level = level_q[view_chan];
    view.requested = req_q[view_chan];
    view.in_flight = in_flight_q[view_chan];
    view.jerk_held = jerk_held_q[view_chan];
    view.active = active_q[view_chan];
    view.hold = hold_q[view_chan];
    view.gen = gen_q[view_chan];
    view.bn = bn_q[view_chan];
    view.limit_flag = limit_flag_q[view_chan];
    view.drop_flag = drop_flag_q[view_chan];
    view.iterations = iter_q[view_chan];
    view.qa = qa_q[view_chan];
    view.synced = synced_q[view_chan];
    view.period = period_q[view_chan];
  end

  // Command fields that the gain unit has no use for
  logic unused_inputs;
  assign unused_inputs = ^{cmd_i};

  `LGN_ASSERT_STABLE(a_result_stable, result_valid_o, result_ready_i, result_o)
  `LGN_ASSERT_NEVER(a_start_busy, start && !seq_idle)
  `LGN_ASSERT_NEVER(a_emit_not_running, emit_valid && seq_idle)
  `LGN_ASSERT_NEVER(a_two_in_flight, $countones(in_flight_q) > 1)
  `LGN_ASSERT_NEVER(a_request_inactive, |(req_q & ~active_q))
  `LGN_ASSERT(a_sent_generation, emit_accept && emit_keep |-> emit_info.gen == gen_q[emit_chan])
  `LGN_ASSERT_NEVER(a_in_flight_idle, seq_idle && |in_flight_q)
  `LGN_ASSERT_KNOWN(a_result_valid_known, result_valid_o)
  `LGN_ASSERT_KNOWN(a_hold_valid_known, hold_valid_o)
  `LGN_ASSERT(a_hold_with_set, hold_valid_o |-> emit_accept && emit_keep &&
                                                emit_info.mode inside {ChanModePullIn, ChanModeFallback, ChanModeAdaptive})
  `LGN_ASSERT_KNOWN(a_limit_known, limit_o)

endmodule
