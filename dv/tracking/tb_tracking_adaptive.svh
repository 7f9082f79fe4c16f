// Adaptive operation of tb_tracking, included in the module

  // A dump waits for its gain set at most one epoch of the 384 MHz clock, as
  // the next dump of the real channel does not wait
  localparam real ClockHz = 384.0e6;

  `include "tb_tracking_lockstep.svh"

  // Lock unit registers
  localparam logic [RegAddrW-1:0] LockIrqEnAddr = RegionLock + 20'h00;
  localparam logic [RegAddrW-1:0] Cn0CfgAddr = RegionLock + 20'h04;
  localparam logic [RegAddrW-1:0] BitSyncAddr = RegionLock + 20'h1C;
  localparam logic [RegAddrW-1:0] SecSyncAddr = RegionLock + 20'h20;
  localparam logic [RegAddrW-1:0] LostCn0Addr = RegionLock + 20'h28;
  localparam logic [RegAddrW-1:0] LockTimeoutAddr = RegionLock + 20'h30;
  localparam logic [RegAddrW-1:0] LostTimeAddr = RegionLock + 20'h34;
  localparam logic [RegAddrW-1:0] LockCfgOffset = 20'h00;
  localparam logic [RegAddrW-1:0] LockStateOffset = 20'h04;
  localparam logic [RegAddrW-1:0] LockEventsOffset = 20'h0C;

  // Lock status word fields
  function automatic int status_mode(logic [31:0] word);
    return int'(word[18:16]);
  endfunction

  function automatic int status_t(logic [31:0] word);
    return int'(word[15:8]);
  endfunction

  bit adaptive_run = 0;
  int adaptive_gap = 120;
  gain_model_pkg::gain_model gmodel;
  gain_model_pkg::gain_expect_t gain_pending[NumChannels];
  bit tracks_pilot[NumChannels];
  bit gain_hold[NumChannels];
  longint gain_hold_since[NumChannels];
  int gain_hold_timeouts = 0;
  int unasked_sets = 0;
  int unit_sets = 0;
  bit set_logged[string];
  int form_logged[string];
  int adaptive_updates = 0;
  int freq_steps = 0;
  int fl_step_updates = 0;
  real worst_freq_step = 0.0;
  real freq_step_limit = 100.0;
  bit have_update[NumChannels];
  longint last_update_freq[NumChannels];
  int adaptive_straddles = 0;
  int adaptive_intervals = 0;
  int last_end_epoch[NumChannels];

  // Kalman sets of the gain unit per channel, those the model runs from a stored covariance,
  // and results with the limit flag
  int kalman_sets[NumChannels];
  int pullin_fll_sets[NumChannels];
  int repeat_sets[NumChannels];
  int limit_sets[NumChannels];
  int model_limit_sets = 0;

  // A set of the gain unit kept for a later host load
  int capture_chan = -1;
  int capture_t = 0;
  bit captured = 0;
  lgn_track_pkg::gain_result_t captured_result;

  // Per-epoch record of the lock status word, and the mode machine's states in order
  logic [31:0] status_trace[NumChannels][$];
  int mode_sequence[NumChannels][$];
  int mode_epoch[NumChannels][$];
  int sync_count[NumChannels];
  int sec_declare_epoch[NumChannels];
  int sync_clears[NumChannels];
  int slips_seen[NumChannels];
  int fl_steps_seen[NumChannels];

  // Gain sets of the channel's generation, with the epoch count when each came
  lgn_track_pkg::gain_result_t set_trace[NumChannels][$];
  int set_epoch[NumChannels][$];

  function automatic logic [RegAddrW-1:0] lock_addr(int c, logic [RegAddrW-1:0] offset);
    return RegionLockChannel + RegAddrW'(c * 256) + offset;
  endfunction

  // LOCK_CFG of a kind: the epoch length code only. ONE stays at its reset value, so E1 and L5
  // channels, started with both sources on, run the two-component meter.
  function automatic logic [31:0] lock_cfg_word(signal_kind_e kind);
    return (kind == SignalE1) ? 32'd2 : 32'd0;
  endfunction

  function automatic logic [RegAddrW-1:0] gain_chan_addr(int c, logic [RegAddrW-1:0] offset);
    return RegionGainChannel + RegAddrW'(c * 256) + offset;
  endfunction

  // Gain registers go to the model that decides which status words ask for a solve
  task automatic gain_write(logic [RegAddrW-1:0] addr, logic [31:0] wdata);
    reg_write(addr, wdata);
    void'(gmodel.write_register(addr, wdata));
  endtask

  // Sets of the gain unit, in the line format of check_bandwidth.py. Kalman sets have no BN.
  function automatic void log_unit_set(int c, lgn_track_pkg::gain_result_t r, gain_model_pkg::gain_expect_t e);
    int fd;
    real ti = real'(r.set.t) * plant[c].epoch_seconds();
    real bn = real'(r.bn) / 256.0;
    bit pll = (r.set.mode == lgn_track_pkg::ModePll);
    string key;
    if (gain_file == "" || !r.set.enable || r.bn == 0) return;
    // Sets that repeat (every pull-in set, say) are checked once
    key = $sformatf("%0d %0d %0d %0d %0d %0d %0d %0d", r.set.t, r.set.mode, r.set.pll_states, r.set.fll_states,
                    r.set.gc, r.set.gf, r.set.hf, r.bn);
    if (set_logged.exists(key)) return;
    set_logged[key] = 1;
    // At most four sets of each form and T, which keeps the script to about a minute
    key = $sformatf("%0d %0d %0d %0d", r.set.t, r.set.mode, r.set.pll_states, r.set.fll_states);
    if (!form_logged.exists(key)) form_logged[key] = 0;
    if (form_logged[key] >= 4) return;
    form_logged[key]++;
    fd = $fopen(gain_file, "a");
    if (fd == 0) return;
    $fwrite(fd, "unit_%s %0d %0d %0d %0d 0 %.9e %.9e %.6f %.6f 0 %0d 1", test_name, c,
            r.set.mode, r.set.pll_states, r.set.fll_states, ti, ti / 2.0, pll ? bn : 0.0,
            (r.set.fll_states == 0) ? 0.0 : pll ? e.fll_bn : bn, r.set.t);
    $fwrite(fd, " %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d 0 0 0 0\n",
            r.set.gc.mant, r.set.gc.expo, r.set.gf.mant, r.set.gf.expo, r.set.gr.mant,
            r.set.gr.expo, r.set.hf.mant, r.set.hf.expo, r.set.hr.mant, r.set.hr.expo);
    $fclose(fd);
    unit_sets++;
  endfunction

  // Gain-model bookkeeping in the unit's own order of events. A status word
  // sampled at cycle p is compared with the last set during p + 1 and is read
  // by a solve that starts at p + 2 or later. A result accepted at cycle r
  // carries the state its solve read when it started.
  typedef struct {
    longint cycle;
    int chan;
  } solve_start_t;

  trk_probe_pkg::probe_status_t model_statuses[$];
  trk_probe_pkg::probe_result_t model_results[$];
  solve_start_t solve_starts[$];
  gain_model_pkg::gain_expect_t solve_expect[NumChannels];
  longint solve_cycle[NumChannels];

  always @(posedge clk) begin
    if (adaptive_run && rst_n && dut.u_gain.start)
      solve_starts.push_back('{cycle: cycle, chan: int'(dut.u_gain.pick_q)});
  end

  function automatic void model_status(trk_probe_pkg::probe_status_t entry);
    lgn_track_pkg::gain_status_t s = entry.status;
    int c = int'(s.chan);
    if (gmodel.status(s)) begin
      gain_pending[c] = gmodel.predict(c);
      gain_hold[c] = gain_pending[c].send;
      gain_hold_since[c] = entry.cycle;
    end else if (s.mode == lgn_track_pkg::ChanModeIdle) begin
      gain_hold[c] = 0;
    end else if (gmodel.chan[c].aid_check && !gain_hold[c]) begin
      gain_model_pkg::gain_expect_t check_expect;
      if (gmodel.level_moves(c, check_expect)) begin
        gain_pending[c] = check_expect;
        gain_hold[c] = 1;
        gain_hold_since[c] = entry.cycle;
      end
    end
  endfunction

  function automatic void model_solve(solve_start_t entry);
    int c = entry.chan;
    solve_expect[c] = gmodel.predict(c);
    solve_expect[c].from_check = gain_pending[c].from_check;
    solve_cycle[c] = entry.cycle;
  endfunction

  function automatic void model_result(trk_probe_pkg::probe_result_t entry);
    lgn_track_pkg::gain_result_t r = entry.result;
    int c = int'(r.chan);
    gain_model_pkg::gain_expect_t e = solve_expect[c];
    bit check_level;
    if (r.gen != generation[c]) return;
    if (!gain_hold[c] && gmodel.chan[c].active) unasked_sets++;
    if (e.kalman) begin
      kalman_sets[c]++;
      if (kalman_sets[c] > 1) repeat_sets[c]++;
      if (e.limit && e.limit_sure) model_limit_sets++;
    end
    if (r.limit) limit_sets[c]++;
    if (r.mode == lgn_track_pkg::ChanModePullIn && r.set.fll_states != 0 && r.bn != 0) pullin_fll_sets[c]++;
    check_level = gmodel.commit(e, int'(r.set.t), e.level);
    set_trace[c].push_back(r);
    set_epoch[c].push_back(status_trace[c].size());
    log_unit_set(c, r, e);
    // A trigger that the running solve did not see asks for one more
    if (gain_hold[c] && gain_hold_since[c] < solve_cycle[c] - 1) gain_hold[c] = 0;
    if (check_level && gmodel.level_moves(c, gain_pending[c])) begin
      gain_hold[c] = 1;
      gain_hold_since[c] = entry.cycle;
    end
    if (c == capture_chan && int'(r.set.t) == capture_t && r.mode == lgn_track_pkg::ChanModeAdaptive && !captured) begin
      captured = 1;
      captured_result = r;
    end
  endfunction

  // Events up to cycle - 1 are all in the queues. Ties go result, solve start, status.
  function automatic void model_events(longint horizon);
    forever begin
      real status_key = 1.0e30, result_key = 1.0e30, start_key = 1.0e30;
      if (model_statuses.size() > 0) status_key = real'(model_statuses[0].cycle) + 1.5;
      if (model_results.size() > 0) result_key = real'(model_results[0].cycle) - 0.25;
      if (solve_starts.size() > 0) start_key = real'(solve_starts[0].cycle);
      if (result_key <= start_key && result_key <= status_key && result_key <= real'(horizon))
        model_result(model_results.pop_front());
      else if (start_key <= status_key && start_key <= real'(horizon))
        model_solve(solve_starts.pop_front());
      else if (status_key <= real'(horizon))
        model_status(model_statuses.pop_front());
      else
        break;
    end
  endfunction

  // Probe events
  // Block variables below are static in an always block, so each is assigned
  // apart from its declaration rather than initialized once at time zero
  always @(posedge clk) begin
    if (adaptive_run) begin
      while (trk_probe_pkg::statuses.size() > 0) begin
        trk_probe_pkg::probe_status_t entry;
        entry = trk_probe_pkg::statuses.pop_front();
        lockstep_status(entry.status);
        model_statuses.push_back(entry);
      end
      while (trk_probe_pkg::results.size() > 0) begin
        trk_probe_pkg::probe_result_t entry;
        entry = trk_probe_pkg::results.pop_front();
        if (entry.result.gen == generation[int'(entry.result.chan)]) lockstep_result(entry.result);
        model_results.push_back(entry);
      end
      model_events(cycle - 1);
      while (trk_probe_pkg::modes.size() > 0) begin
        lgn_track_pkg::mode_event_t m;
        int c;
        m = trk_probe_pkg::modes.pop_front().event_word;
        c = int'(m.chan);
        if (m.gen == generation[c]) begin
          mode_sequence[c].push_back(int'(m.mode));
          mode_epoch[c].push_back(sent_epochs[c]);
        end
      end
      while (trk_probe_pkg::steps.size() > 0) begin
        lgn_track_pkg::freq_step_t fs;
        fs = trk_probe_pkg::steps.pop_front().step;
        if (fs.gen == generation[int'(fs.chan)]) fl_steps_seen[int'(fs.chan)]++;
        lockstep_step(fs);
      end
      while (trk_probe_pkg::syncs.size() > 0) begin
        lgn_track_pkg::sync_event_t s;
        s = trk_probe_pkg::syncs.pop_front().event_word;
        if (s.gen == generation[int'(s.chan)]) begin
          int c;
          c = int'(s.chan);
          sync_count[c]++;
          if (s.kind == lgn_track_pkg::SyncSecDeclare && sec_declare_epoch[c] < 0) sec_declare_epoch[c] = sent_epochs[c];
          if (s.kind == lgn_track_pkg::SyncClear) sync_clears[c]++;
          if (s.kind == lgn_track_pkg::SyncSecSlip) slips_seen[c]++;
        end
      end
    end
  end

  // The loop model is not used here, because the gain sets come from the gain unit. A channel's
  // next dump waits until its update has had time to land (the loop engine takes 88 cycles) and
  // until any gain solve that its last status asked for has returned.
  function automatic bit adaptive_eligible(int c);
    if (!plant[c].running || sent_epochs[c] >= target_epochs[c]) return 0;
    if (cycle - last_dump_cycle[c] < adaptive_gap) return 0;
    if (gain_hold[c]) begin
      if (real'(cycle - gain_hold_since[c]) < ClockHz * plant[c].epoch_seconds()) return 0;
      gain_hold_timeouts++;
      gain_hold[c] = 0;
    end
    return 1;
  endfunction

  task automatic adaptive_epoch(int c);
    epoch_dump_t next_dump = plant[c].make_dump();
    if (!next_dump.partial) begin
      phase_trace[c].push_back(plant[c].last_phase_error);
      freq_trace[c].push_back(plant[c].last_freq_error * SampleRate);
      epoch_of_end[c][longint'(next_dump.index)] = int'(next_dump.epoch);
      status_trace[c].push_back(lock_status[c]);
    end
    offer_dump(next_dump, last_dump_cycle[c]);
    sent_epochs[c]++;
  endtask

  // Updates go to the plant. The frequency of consecutive updates must not jump, and no
  // interval of a data channel may straddle a bit edge once the loop has bit sync.
  function automatic void adaptive_update(nco_update_t got, longint at_cycle);
    int c = int'(got.chan);
    longint n_e = longint'(got.apply_index) - UpdateDelay;
    real fl_step_hz;
    if (int'(got.gen) != int'(generation[c])) begin
      check(at_cycle <= cmd_cycle[c] + 1, $sformatf("channel %0d update of an old generation at cycle %0d", c, at_cycle));
      return;
    end
    adaptive_updates++;
    fl_step_hz = lockstep_update(got);
    if (fl_step_hz != 0.0) fl_step_updates++;
    if (have_update[c]) begin
      real step = real'(longint'(got.carr_freq) - last_update_freq[c]) / Two48 * SampleRate - fl_step_hz;
      if (step < 0.0) step = -step;
      if (step > worst_freq_step) worst_freq_step = step;
      if (step > freq_step_limit) begin
        freq_steps++;
        $error("channel %0d NCO frequency steps by %0.2f Hz between two updates%s", c, step,
               (fl_step_hz != 0.0) ? $sformatf(" besides the model's false-lock step of %0.2f Hz", fl_step_hz) : "");
      end
    end
    have_update[c] = 1;
    last_update_freq[c] = longint'(got.carr_freq);
    if (epoch_of_end[c].exists(n_e)) begin
      int last = epoch_of_end[c][n_e];
      int first = last_end_epoch[c] + 1;
      int start_index = first - plant_first_epoch(c);
      if (!tracks_pilot[c] && last_end_epoch[c] >= 0 && start_index >= 0
          && start_index < status_trace[c].size() && status_trace[c][start_index][3] && last > first) begin
        bit ok = 1;
        int length = last - first + 1;
        for (int e = first + 1; e <= last; e++)
          if (plant[c].is_bit_edge(e) && !(length % plant[c].epochs_per_bit == 0 && plant[c].is_bit_edge(first))) ok = 0;
        adaptive_intervals++;
        if (!ok) begin
          adaptive_straddles++;
          $error("channel %0d interval of epochs %0d to %0d straddles a bit edge after bit sync", c, first, last);
        end
      end
      last_end_epoch[c] = last;
    end
    plant[c].take_update(got);
  endfunction

  // Epoch number of the first entry of a channel's traces
  function automatic int plant_first_epoch(int c);
    return 0;
  endfunction

  // Setup

  task automatic adaptive_init();
    adaptive_run = 1;
    void'($value$plusargs("ADAPTIVE_GAP=%d", adaptive_gap));
    gmodel = new(NumChannels);
    check(gmodel.load_table("dv/gain/pif_table.csv"), "the gain model reads the correction table");
    check(trk_probe_pkg::gain_bound && trk_probe_pkg::lock_bound, "the gain and lock unit probes are bound");
    for (int c = 0; c < NumChannels; c++) begin
      gain_hold[c] = 0;
      have_update[c] = 0;
      last_end_epoch[c] = -1;
      kalman_sets[c] = 0;
      pullin_fll_sets[c] = 0;
      repeat_sets[c] = 0;
      limit_sets[c] = 0;
      sync_count[c] = 0;
      sec_declare_epoch[c] = -1;
      sync_clears[c] = 0;
      slips_seen[c] = 0;
      fl_steps_seen[c] = 0;
    end
    // The coefficient rows reset to the published tables, so only the enable is written
    gain_write(gain_model_pkg::CtrlAddr, 32'h1);
  endtask

  // Starts a channel in adaptive operation
  task automatic adaptive_start(int c, signal_kind_e kind, real cn0, bit noise, real offset_hz,
                                bit pilot, int bit_period, int pilot_sec_offset = 0,
                                bit pilot_synced = 0, bit kalman = 0, int data_sec_offset = 0);
    int epoch_ms;
    configure(c, kind);
    plant[c].set_cn0(cn0, noise);
    tracks_pilot[c] = pilot;
    epoch_ms = (kind == SignalE1) ? 4 : 1;
    reg_write(chan_addr(c, TrackCfgOffset), (32'(bit_period) << 16) | (32'd1 << 12) | 32'(pilot));
    reg_write(lock_addr(c, LockCfgOffset), lock_cfg_word(kind));
    gain_write(gain_chan_addr(c, 20'h00), {20'd0, 4'(epoch_ms), 6'd0, kalman, 1'b0});
    start_channel(c, 4000 + 97 * c, offset_hz, data_sec_offset, pilot_sec_offset);
    lockstep_start(c, kind, pilot);
    gmodel.start(start_cmd[c]);
    sec_declare_epoch[c] = -1;
    sync_clears[c] = 0;
    slips_seen[c] = 0;
    fl_steps_seen[c] = 0;
    gain_pending[c] = gmodel.predict(c);
    gain_hold[c] = gain_pending[c].send;
    // A command acts in the cycle it is taken, a cycle ahead of a status word
    gain_hold_since[c] = cmd_cycle[c] - 1;
    if (pilot_synced) plant[c].pilot_sync = 1;
    status_trace[c].delete();
    mode_sequence[c].delete();
    mode_epoch[c].delete();
    mode_sequence[c].push_back(int'(lgn_track_pkg::ChanModePullIn));
    mode_epoch[c].push_back(0);
    set_trace[c].delete();
    set_epoch[c].delete();
    have_update[c] = 0;
    last_end_epoch[c] = -1;
  endtask

  // Starts a channel in host operation with a fixed 3-state PLL at 5 Hz, T = 1
  task automatic host_start(int c, signal_kind_e kind, real cn0, bit pilot, int bit_period,
                            int pilot_sec_offset = 0, bit pilot_synced = 0);
    loop_design_t plan;
    configure(c, kind);
    plant[c].set_cn0(cn0, 1);
    tracks_pilot[c] = pilot;
    plan = test_plans::host_design(1, plant[c].epoch_seconds(), 1, 3, 5.0, 0, 0.0, 1);
    reg_write(chan_addr(c, TrackCfgOffset), (32'(bit_period) << 16) | (32'd1 << 4) | 32'(pilot));
    reg_write(lock_addr(c, LockCfgOffset), lock_cfg_word(kind));
    load_design(c, plan, next_generation(c, 1));
    start_channel(c, 4000 + 97 * c, 0.0, 0, pilot_sec_offset);
    if (pilot_synced) plant[c].pilot_sync = 1;
    status_trace[c].delete();
    mode_sequence[c].delete();
    mode_epoch[c].delete();
    have_update[c] = 0;
    last_end_epoch[c] = -1;
  endtask

  task automatic read_lock_state(int c, output real cn0, output bit valid, output logic [31:0] word);
    reg_read(lock_addr(c, LockStateOffset), word);
    cn0 = real'(word[9:0]) / 16.0;
    valid = word[10];
  endtask

  function automatic string mode_name(int m);
    case (m)
      0: return "idle";
      1: return "pull-in";
      2: return "PLL start";
      3: return "adaptive";
      4: return "fallback";
      5: return "lost";
      6: return "re-entry";
      default: return "?";
    endcase
  endfunction

  function automatic string sequence_text(int c);
    string text = "";
    foreach (mode_sequence[c][k])
      text = {text, (k == 0) ? "" : " > ", $sformatf("%s@%0d", mode_name(mode_sequence[c][k]), mode_epoch[c][k])};
    return text;
  endfunction

  function automatic bit visited(int c, lgn_track_pkg::chan_mode_e m);
    foreach (mode_sequence[c][k]) if (mode_sequence[c][k] == int'(m)) return 1;
    return 0;
  endfunction

  // Epochs of a trace in which the lock status word had a given field
  function automatic int first_epoch_with(int c, int bit_index);
    foreach (status_trace[c][k]) if (status_trace[c][k][bit_index]) return k;
    return -1;
  endfunction

  // Registers of a channel, for the log
  task automatic show_channel(int c);
    logic [31:0] track_status, events, gain_status, lock_state;
    reg_read(chan_addr(c, TrackStatusOffset), track_status);
    reg_read(chan_addr(c, GainEventsOffset), events);
    reg_read(gain_chan_addr(c, 20'h04), gain_status);
    reg_read(lock_addr(c, LockStateOffset), lock_state);
    $display("channel %0d: TRACK_STATUS 0x%08x GAIN_EVENTS 0x%02x GAIN_CHAN_STATUS 0x%08x LOCK_STATE 0x%08x lock status word 0x%08x",
             c, track_status, events[4:0], gain_status, lock_state, lock_status[c]);
  endtask

  // Figures at the end of every adaptive test
  task automatic adaptive_report();
    for (int c = 0; c < NumChannels; c++) if (status_trace[c].size() > 0) show_channel(c);
    $display("adaptive %s: %0d updates, %0d with a false-lock step of the model, %0d gain sets from the unit logged, worst frequency step %0.3f Hz between updates besides those, %0d steps over %0.1f Hz",
             test_name, adaptive_updates, fl_step_updates, unit_sets, worst_freq_step, freq_steps, freq_step_limit);
    $display("adaptive %s: %0d intervals after bit sync, %0d straddled an edge, %0d gain holds timed out, %0d sets not asked for by the gain model",
             test_name, adaptive_intervals, adaptive_straddles, gain_hold_timeouts, unasked_sets);
    check(freq_steps == 0, "no NCO frequency step between updates");
    check(adaptive_straddles == 0, "no interval straddles a bit edge after bit sync");
    lockstep_report();
  endtask

  `include "tb_tracking_adaptive_tests.svh"
