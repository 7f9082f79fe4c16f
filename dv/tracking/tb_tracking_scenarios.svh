// Scenarios of adaptive operation on the seeds of the model's bounds campaign, included in the module

  // Bounds of adaptive operation in seconds from the start
  typedef struct {
    real bit_sync;
    real claim;
    real adaptive;
    real raised;
  } scen_bound_t;

  int scen_seed = 1;
  int scen_lines = 0;

  // Seed of a campaign trial, so that a channel sees the noise, Doppler, bit phase and
  // secondary offset of the model's trial with the same seed
  function automatic longint unsigned scen_trial_seed();
    return longint'(scen_seed) * 64'd1000003;
  endfunction

  function automatic string scen_kind_name(signal_kind_e kind);
    return (kind == SignalGpsCa) ? "GPS C/A" : (kind == SignalE1) ? "E1 pilot" : "L5 pilot";
  endfunction

  // Weak starts: largest start error that the specification accepts at each C/N0
  function automatic real scen_max_error(signal_kind_e kind, real cn0);
    return (cn0 < 26.0) ? 10.0 : 25.0;
  endfunction

  // Sync (bit sync for GPS C/A, secondary sync for a pilot), phase lock, Adaptive and raised T
  function automatic scen_bound_t scen_start_bound(signal_kind_e kind, real cn0, real error_hz);
    bit wide = error_hz > 1.5;
    case (kind)
      SignalGpsCa: begin
        if (cn0 < 26.0) return wide ? '{10.5, 12.0, 12.0, 12.0} : '{9.5, 12.0, 12.0, 12.0};
        if (cn0 < 28.0) return wide ? '{5.0, 12.0, 12.0, 12.0} : '{6.0, 11.0, 11.5, 11.5};
        return wide ? '{3.0, 8.5, 10.5, 10.5} : '{3.0, 7.0, 7.0, 7.0};
      end
      SignalE1: begin
        if (cn0 < 26.0) return wide ? '{1.0, 12.0, 12.0, 12.0} : '{1.0, 6.5, 11.5, 11.5};
        return wide ? '{1.0, 8.0, 11.0, 11.0} : '{1.0, 4.5, 5.0, 8.0};
      end
      default: begin
        if (cn0 < 26.0) return wide ? '{1.0, 12.0, 12.0, 12.0} : '{1.0, 11.5, 12.0, 12.0};
        return wide ? '{1.0, 7.5, 8.0, 8.0} : '{1.0, 4.5, 8.0, 8.0};
      end
    endcase
  endfunction

  // Re-entry after the step, ramp, false lock and loss
  localparam real ScenReentry40Bound = 2.0;
  localparam real ScenReentry30Bound = 6.5;
  localparam real ScenRampStartBound = 5.0;
  localparam real ScenFalseLockWindow = 5.0;
  localparam real ScenLostBound = 2.5;
  localparam real ScenClaimRate = 0.01;

  // Starts channel c as the campaign starts its trial: Doppler, carrier phase, bit phase and
  // secondary offset of the seed, the low-quality oscillator, the NCO error_hz below the carrier
  task automatic scen_start(int c, signal_kind_e kind, real cn0, real error_hz);
    longint unsigned seed = scen_trial_seed();
    bit pilot = (kind != SignalGpsCa);
    int sec_true;
    real doppler = -3000.0 + real'(seed % 64'd997) * 6.0;
    plant[c].rng = new(seed);
    plant[c].set_kind(kind);
    plant[c].traj = new(real'(seed % 64'd100) / 100.0, doppler, 0.0, 0.0);
    plant[c].set_oscillator(1.0e-21, 2.0e-20, (kind == SignalL5) ? 1176.45e6 : 1575.42e6, seed);
    sec_true = pilot ? int'(seed % longint'(plant[c].pilot_sec.size())) : 0;
    if (pilot) adaptive_start(c, kind, cn0, 1, error_hz, 1, 1, sec_true);
    else adaptive_start(c, kind, cn0, 1, error_hz, 0, 20);
    plant[c].bit_offset = pilot ? 0 : int'(seed % 64'd20);
  endtask

  // Seconds from the start of the first epoch of a trace with a status bit set, in a mode
  // other than the ones excluded, or -1
  function automatic real scen_first(int c, int bit_index, bit skip_pull = 0);
    real epoch_s = plant[c].epoch_seconds();
    foreach (status_trace[c][k]) begin
      logic [31:0] word = status_trace[c][k];
      if (word[bit_index] && !(skip_pull && (status_mode(word) == 1 || status_mode(word) == 4)))
        return real'(k + 1) * epoch_s;
    end
    return -1.0;
  endfunction

  function automatic real scen_first_raised(int c, int from_epoch = 0);
    foreach (status_trace[c][k])
      if (k >= from_epoch && status_mode(status_trace[c][k]) == 3 && status_t(status_trace[c][k]) > 1)
        return real'(k + 1) * plant[c].epoch_seconds();
    return -1.0;
  endfunction

  function automatic real scen_mode_time(int c, lgn_track_pkg::chan_mode_e m, int from_epoch = 0);
    foreach (mode_sequence[c][k])
      if (mode_sequence[c][k] == int'(m) && mode_epoch[c][k] >= from_epoch)
        return real'(mode_epoch[c][k]) * plant[c].epoch_seconds();
    return -1.0;
  endfunction

  function automatic string scen_time(real t);
    return (t < 0.0) ? "never" : $sformatf("%0.2f s", t);
  endfunction

  // One line per scenario and channel, for the test plan. A miss counts as an error without
  // $error, because the simulator stops at its error limit and would hide the lines after it.
  int scen_misses = 0;

  function automatic void scen_outcome(string scenario, bit ok, string detail);
    scen_lines++;
    checks++;
    $display("scenario %s seed %0d: %s, %s", scenario, scen_seed, ok ? "met" : "NOT MET", detail);
    if (!ok) begin
      errors++;
      scen_misses++;
    end
  endfunction

  function automatic bit scen_within(real t, real bound);
    return t >= 0.0 && t <= bound;
  endfunction

  // Weak start of one channel against its bounds
  function automatic void scen_judge_start(int c, signal_kind_e kind, real cn0, real error_hz);
    scen_bound_t b = scen_start_bound(kind, cn0, error_hz);
    bit pilot = (kind != SignalGpsCa);
    real t_sync = scen_first(c, pilot ? 4 : 3);
    real t_claim = scen_first(c, 1, 1);
    real t_adaptive = scen_mode_time(c, lgn_track_pkg::ChanModeAdaptive);
    real t_raised = scen_first_raised(c);
    string name = $sformatf("weak start %s %0.0f dB-Hz %0.0f Hz", scen_kind_name(kind), cn0, error_hz);
    $display("%s: %s", name, sequence_text(c));
    scen_outcome({name, pilot ? ", secondary sync" : ", bit sync"}, scen_within(t_sync, b.bit_sync),
                 $sformatf("%s, bound %0.1f s", scen_time(t_sync), b.bit_sync));
    scen_outcome({name, ", phase lock"}, scen_within(t_claim, b.claim),
                 $sformatf("%s, bound %0.1f s", scen_time(t_claim), b.claim));
    scen_outcome({name, ", Adaptive"}, scen_within(t_adaptive, b.adaptive),
                   $sformatf("%s, bound %0.1f s", scen_time(t_adaptive), b.adaptive));
    scen_outcome({name, ", raised T"}, scen_within(t_raised, b.raised),
                 $sformatf("%s, bound %0.1f s, largest T %0d", scen_time(t_raised), b.raised,
                           largest_t(c, 0, status_trace[c].size() - 1, -1)));
    scen_outcome({name, ", never lost"}, !visited(c, lgn_track_pkg::ChanModeLost), sequence_text(c));
  endfunction

  // GPS C/A at 25, 27 and 30 dB-Hz, 1 Hz off and at the largest start error, 12 s
  task automatic test_scen_weak_ca();
    real levels[3] = '{25.0, 27.0, 30.0};
    adaptive_init();
    for (int c = 0; c < 6; c++) scen_start(c, SignalGpsCa, levels[c % 3], (c < 3) ? 1.0 : scen_max_error(SignalGpsCa, levels[c % 3]));
    run_all(6, 12000);
    for (int c = 0; c < 6; c++) scen_judge_start(c, SignalGpsCa, levels[c % 3], (c < 3) ? 1.0 : scen_max_error(SignalGpsCa, levels[c % 3]));
    adaptive_report();
  endtask

  // E1 and L5 pilots at 25 and 27 dB-Hz, 1 Hz off and at the largest start error, 12 s
  task automatic test_scen_weak_pilot();
    real levels[2] = '{25.0, 27.0};
    signal_kind_e kinds[2] = '{SignalE1, SignalL5};
    int epochs[$];
    adaptive_init();
    for (int c = 0; c < 8; c++) begin
      signal_kind_e kind = kinds[c / 4];
      real cn0 = levels[c % 2];
      scen_start(c, kind, cn0, (c % 4 < 2) ? 1.0 : scen_max_error(kind, cn0));
      epochs.push_back((kind == SignalE1) ? 3000 : 12000);
    end
    adaptive_run_to(epochs);
    for (int c = 0; c < 8; c++) begin
      signal_kind_e kind = kinds[c / 4];
      real cn0 = levels[c % 2];
      scen_judge_start(c, kind, cn0, (c % 4 < 2) ? 1.0 : scen_max_error(kind, cn0));
    end
    adaptive_report();
  endtask

  // Phase step of a quarter cycle with a 40 Hz step at 6 s on GPS C/A at 40 dB-Hz, then 40 or
  // 30 dB-Hz; the 515 Hz/s ramp from the start and from 6 s; the signal lost at 6 s
  task automatic test_scen_events();
    int event_epoch = 6000;
    real event_s = 6.0;
    adaptive_init();
    for (int c = 0; c < 5; c++) scen_start(c, SignalGpsCa, 40.0, 1.0);
    plant[2].traj.add_jerk(0.001, 51500.0);
    plant[2].traj.add_jerk(0.011, 0.0);
    plant[3].traj.add_jerk(event_s, 51500.0);
    plant[3].traj.add_jerk(event_s + 0.01, 0.0);
    run_all(5, event_epoch);
    for (int c = 0; c < 2; c++) begin
      int last;
      real t0 = plant[c].sample_time(plant[c].next_first);
      plant[c].traj.add_jerk(t0, plant[c].traj.jerk(t0));
      last = plant[c].traj.seg_time.size() - 1;
      plant[c].traj.seg_phase[last] += 0.25;
      plant[c].traj.add_step(t0 + 1.0e-6, 40.0);
    end
    plant[1].set_cn0(30.0, 1);
    plant[4].amplitude = 0.0;
    run_all(5, 15000 - event_epoch);

    // Re-entry
    for (int c = 0; c < 2; c++) begin
      real bound = (c == 0) ? ScenReentry40Bound : ScenReentry30Bound;
      real t_drop = scen_mode_time(c, lgn_track_pkg::ChanModeFallback, event_epoch);
      real t_back = scen_mode_time(c, lgn_track_pkg::ChanModeAdaptive, event_epoch);
      int later = count_after(c, lgn_track_pkg::ChanModeFallback, event_epoch) - 1;
      string name = $sformatf("re-entry at %0d dB-Hz", (c == 0) ? 40 : 30);
      $display("%s: %s", name, sequence_text(c));
      scen_outcome({name, ", fallback"}, t_drop >= 0.0, $sformatf("fallback at %s", scen_time(t_drop)));
      scen_outcome({name, ", back in Adaptive"}, t_drop >= 0.0 && t_back >= t_drop && t_back - t_drop <= bound,
                   $sformatf("%0.2f s after the fallback, bound %0.1f s", (t_back < 0.0 || t_drop < 0.0) ? -1.0 : t_back - t_drop, bound));
      scen_outcome({name, ", no further fallback"}, later <= 0 && status_mode(status_trace[c][$]) == 3,
                   $sformatf("%0d further fallbacks, final mode %s", (later < 0) ? 0 : later, mode_name(status_mode(status_trace[c][$]))));
    end

    // Ramp
    for (int c = 2; c < 4; c++) begin
      string name = (c == 2) ? "ramp 515 Hz/s from the start" : "ramp 515 Hz/s from 6 s";
      real t_adaptive = scen_mode_time(c, lgn_track_pkg::ChanModeAdaptive);
      int from = (c == 2) ? 0 : event_epoch;
      $display("%s: %s", name, sequence_text(c));
      if (c == 2)
        scen_outcome({name, ", Adaptive"}, scen_within(t_adaptive, ScenRampStartBound),
                     $sformatf("%s, bound %0.1f s", scen_time(t_adaptive), ScenRampStartBound));
      scen_outcome({name, ", Adaptive at 12 s"}, status_mode(status_trace[c][11999]) == 3 && !visited(c, lgn_track_pkg::ChanModeLost),
                   $sformatf("mode %s at 12 s, |df| %0.2f Hz over the last 0.5 s, %0d fallbacks", mode_name(status_mode(status_trace[c][11999])),
                             final_freq_error(c, 500), count_after(c, lgn_track_pkg::ChanModeFallback, from)));
    end

    // Loss of the signal
    begin
      real t_lost = scen_mode_time(4, lgn_track_pkg::ChanModeLost, event_epoch);
      $display("loss at 6 s: %s", sequence_text(4));
      scen_outcome("loss of signal, Lost", t_lost >= 0.0 && t_lost - event_s <= ScenLostBound,
                   $sformatf("Lost %0.2f s after the loss, bound %0.1f s", (t_lost < 0.0) ? -1.0 : t_lost - event_s, ScenLostBound));
    end
    adaptive_report();
  endtask

  // 180-degree false lock at T of 1, 4 or 20 ms. The coefficient rows ask for that T at every
  // C/N0, which is the value under test. A step of 1/(2T) in Adaptive invites the false lock.
  task automatic test_scen_false_lock();
    int t = 20;
    int step_epoch;
    real ferr;
    real t_back;
    int flagged = 0;
    void'($value$plusargs("FALSE_LOCK_T=%d", t));
    adaptive_init();
    for (int r = 0; r < gain_model_pkg::NumRows; r++) begin
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32), gain_model_pkg::real_word((real'(t) + 0.5) * 1.0e-3));
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32 + 4), 0);
    end
    scen_start(0, SignalGpsCa, 38.0, 1.0);
    run_all(1, 4000);
    step_epoch = status_trace[0].size();
    plant[0].traj.add_step(plant[0].sample_time(plant[0].next_first), 500.0 / real'(t));
    run_all(1, $rtoi(ScenFalseLockWindow * 1000.0));
    for (int k = step_epoch; k < status_trace[0].size(); k++) if (status_trace[0][k][2]) flagged++;
    ferr = final_freq_error(0, 500);
    $display("false lock at T = %0d ms: %s; T before the step %0d, %0d epochs flagged after it", t, sequence_text(0),
             status_t(status_trace[0][step_epoch - 1]), flagged);
    scen_outcome($sformatf("false lock T %0d ms, T before the step", t), status_t(status_trace[0][step_epoch - 1]) == t
                 && status_mode(status_trace[0][step_epoch - 1]) == 3,
                 $sformatf("T %0d in mode %s", status_t(status_trace[0][step_epoch - 1]), mode_name(status_mode(status_trace[0][step_epoch - 1]))));
    scen_outcome($sformatf("false lock T %0d ms, flagged", t), flagged > 0,
                 $sformatf("%0d epochs with false lock in the lock status word after the step", flagged));
    scen_outcome($sformatf("false lock T %0d ms, corrected", t), ferr < 250.0 / real'(t) && status_mode(status_trace[0][$]) == 3,
                 $sformatf("|df| %0.2f Hz over the last 0.5 s and mode %s %0.1f s after the step", ferr,
                           mode_name(status_mode(status_trace[0][$])), ScenFalseLockWindow));
    adaptive_report();
  endtask

  // Claims of an open loop held 1/8 and 1/2 of 1/T off the carrier at 20 and 30 dB-Hz, T of 1,
  // 4 and 20 ms. The host's open-loop set holds the offset, as in the model's claim campaign.
  // A set above one epoch needs bit sync and may not be pending at a start, so the channel
  // starts on one epoch with bit sync given, and the set of T lands at the next bit start, the
  // second epoch. The data bits are fixed, so the plant's bit phase only places that start.
  task automatic test_scen_claims();
    int t_values[3] = '{1, 4, 20};
    real levels[2] = '{20.0, 30.0};
    real fractions[2] = '{0.125, 0.5};
    int epochs[$];
    adaptive_init();
    for (int c = 0; c < 12; c++) begin
      int t = t_values[c / 4];
      longint unsigned seed = scen_trial_seed();
      gain_set_t set = open_loop_set();
      real offset = fractions[c % 2] / (real'(t) * 1.0e-3);
      configure(c, SignalGpsCa);
      plant[c].rng = new(seed);
      plant[c].traj = new(real'(seed % 64'd100) / 100.0, -3000.0 + real'(seed % 64'd997) * 6.0, 0.0, 0.0);
      plant[c].set_oscillator(1.0e-21, 2.0e-20, 1575.42e6, seed);
      plant[c].set_cn0(levels[(c / 2) % 2], 1);
      plant[c].fixed_bits = 1;
      tracks_pilot[c] = 0;
      set.t = 1;
      set.mode = 1;
      set.pll_states = 2;
      set.enable = 1;
      plant[c].bit_offset = 19;
      write_track_cfg(c, 1'b0, 1, 1'b1, 20, (20 - plant[c].bit_offset % 20) % 20);
      reg_write(lock_addr(c, LockCfgOffset), lock_cfg_word(SignalGpsCa));
      load_gains(c, set, next_generation(c, 1));
      start_channel(c, 4000 + 97 * c, offset, 0, 0);
      set.t = t;
      load_gains(c, set, generation[c]);
      status_trace[c].delete();
      mode_sequence[c].delete();
      mode_epoch[c].delete();
      have_update[c] = 0;
      last_end_epoch[c] = -1;
      epochs.push_back((t == 20) ? 4000 : 2000);
    end
    adaptive_run_to(epochs);
    for (int c = 0; c < 12; c++) begin
      int t = t_values[c / 4];
      int intervals = 0, claims = 0;
      for (int k = t - 1; k < status_trace[c].size(); k += t) begin
        intervals++;
        if (status_trace[c][k][1]) claims++;
      end
      scen_outcome($sformatf("claims T %0d ms %0.0f dB-Hz %0.3f/T off", t, levels[(c / 2) % 2], fractions[c % 2]),
                   intervals > 0 && real'(claims) < ScenClaimRate * real'(intervals),
                   $sformatf("%0d of %0d intervals claimed, bound %0.0f%%", claims, intervals, 100.0 * ScenClaimRate));
    end
    adaptive_report();
  endtask

  task automatic run_scenario_test(string name, output bit known);
    void'($value$plusargs("SEED=%d", scen_seed));
    // Up to 15,000 epochs a channel at about 130 cycles each, and the gain holds
    watchdog_cycles = 8_000_000;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    known = 1;
    case (name)
      "scen_weak_ca": fork test_scen_weak_ca(); join
      "scen_weak_pilot": fork test_scen_weak_pilot(); join
      "scen_events": fork test_scen_events(); join
      "scen_false_lock": fork test_scen_false_lock(); join
      "scen_claims": fork test_scen_claims(); join
      default: known = 0;
    endcase
    if (known) $display("scenarios %s seed %0d: %0d of %0d outcomes not met", name, scen_seed, scen_misses, scen_lines);
  endtask
