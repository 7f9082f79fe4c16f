// Adaptive operation from the register reset values: weak starts, re-entry, the ramp on a
// synchronized pilot, the watch on bit and secondary sync, and secondary sync at 25 dB-Hz.
// Included in the module after the adaptive tests.

  // Secondary sync at 25 dB-Hz must be reached well inside the first second
  localparam int SecSyncBoundMs = 1000;

  function automatic bit sec_aligned(int c, bit pilot);
    if (pilot) return plant[c].pilot_sec_index == (plant[c].next_epoch + plant[c].pilot_sec_true_offset) % plant[c].pilot_sec.size();
    return plant[c].data_sec_index == (plant[c].next_epoch + plant[c].data_sec_true_offset) % plant[c].data_sec.size();
  endfunction

  function automatic int epoch_ms_of(int c);
    return $rtoi(plant[c].epoch_seconds() * 1000.0 + 0.5);
  endfunction

  // Mode changes after a given epoch
  function automatic bit visited_after(int c, lgn_track_pkg::chan_mode_e m, int epoch);
    foreach (mode_sequence[c][k]) if (mode_sequence[c][k] == int'(m) && mode_epoch[c][k] >= epoch) return 1;
    return 0;
  endfunction

  function automatic int count_after(int c, lgn_track_pkg::chan_mode_e m, int epoch);
    int n = 0;
    foreach (mode_sequence[c][k]) if (mode_sequence[c][k] == int'(m) && mode_epoch[c][k] >= epoch) n++;
    return n;
  endfunction

  // Fraction of the epochs from first to last with phase lock in the lock status word
  function automatic real lock_fraction(int c, int first, int last);
    int n = 0, locked = 0;
    for (int k = first; k <= last && k < status_trace[c].size(); k++) begin
      n++;
      if (status_trace[c][k][1]) locked++;
    end
    return (n == 0) ? 0.0 : real'(locked) / real'(n);
  endfunction

  function automatic int largest_t(int c, int first, int last, int mode);
    int t = 0;
    for (int k = first; k <= last && k < status_trace[c].size(); k++)
      if ((mode < 0 || status_mode(status_trace[c][k]) == mode) && status_t(status_trace[c][k]) > t) t = status_t(status_trace[c][k]);
    return t;
  endfunction

  // Every offset of the 20-chip L5 pilot code, the 25-chip E1-C code and the 10-chip L5 data
  // code at 25 dB-Hz, in adaptive operation from the reset values
  task automatic test_sec_sync();
    int epochs[$];
    int worst_ms[3] = '{0, 0, 0};
    int misses[3] = '{0, 0, 0};
    string names[3] = '{"L5 pilot", "E1-C", "L5 data"};
    adaptive_init();
    for (int c = 0; c < 55; c++) begin
      if (c < 20) begin
        adaptive_start(c, SignalL5, 25.0, 1, 0.0, 1, 1, c);
        epochs.push_back(1000);
      end else if (c < 45) begin
        adaptive_start(c, SignalE1, 25.0, 1, 0.0, 1, 1, c - 20);
        epochs.push_back(250);
      end else begin
        adaptive_start(c, SignalL5, 25.0, 1, 0.0, 0, 10, 0, 0, 0, c - 45);
        plant[c].bit_offset = c - 45;
        epochs.push_back(1000);
      end
    end
    adaptive_run_to(epochs);
    for (int c = 0; c < 55; c++) begin
      real cn0;
      bit valid;
      logic [31:0] word;
      int code = (c < 20) ? 0 : (c < 45) ? 1 : 2;
      int offset = (c < 20) ? c : (c < 45) ? c - 20 : c - 45;
      bit aligned = sec_aligned(c, code != 2);
      int at_ms = sec_declare_epoch[c] * epoch_ms_of(c);
      bit ok;
      read_lock_state(c, cn0, valid, word);
      ok = word[19] && aligned && sec_declare_epoch[c] >= 0 && at_ms <= SecSyncBoundMs;
      $display("sec_sync: %s offset %2d: secondary sync %0d declared at %0d ms, bank index aligned %0d, %0d slips, %s",
               names[code], offset, word[19], (sec_declare_epoch[c] < 0) ? -1 : at_ms, aligned, slips_seen[c], sequence_text(c));
      if (!ok) misses[code]++;
      if (sec_declare_epoch[c] >= 0 && at_ms > worst_ms[code]) worst_ms[code] = at_ms;
      check(ok, $sformatf("%s offset %0d: secondary sync %0d at %0d ms, aligned %0d, bound %0d ms", names[code], offset,
                          word[19], at_ms, aligned, SecSyncBoundMs));
      if (code == 2) check(word[18], $sformatf("L5 data offset %0d: bit sync follows secondary sync", offset));
    end
    for (int k = 0; k < 3; k++)
      $display("sec_sync: %s: %0d offsets missed, latest declaration at %0d ms", names[k], misses[k], worst_ms[k]);
    adaptive_report();
  endtask

  // A host SEC_CORRECT with the right amount, 50 ms after the start, ends the search
  task automatic test_sec_sync_host();
    int epochs[$] = '{1000, 250, 1000};
    int offsets[3] = '{13, 17, 7};
    int slips_before[3];
    adaptive_init();
    adaptive_start(0, SignalL5, 25.0, 1, 0.0, 1, 1, offsets[0]);
    adaptive_start(1, SignalE1, 25.0, 1, 0.0, 1, 1, offsets[1]);
    adaptive_start(2, SignalL5, 25.0, 1, 0.0, 0, 10, 0, 0, 0, offsets[2]);
    plant[2].bit_offset = offsets[2];
    begin
      int first[$] = '{50, 13, 50};
      adaptive_run_to(first);
    end
    for (int c = 0; c < 3; c++) begin
      chan_cmd_t command = '0;
      bit pilot = (c != 2);
      int length = pilot ? plant[c].pilot_sec.size() : plant[c].data_sec.size();
      int index = pilot ? plant[c].pilot_sec_index : plant[c].data_sec_index;
      int truth = (plant[c].next_epoch + (pilot ? plant[c].pilot_sec_true_offset : plant[c].data_sec_true_offset)) % length;
      int amount = (truth - index + length) % length;
      command.op = CmdSecCorrect;
      command.chan = chan_t'(c);
      command.gen = generation[c];
      if (pilot) command.pilot_corr = '{valid: 1'b1, amount: SecIndexW'(amount)};
      else command.data_corr = '{valid: 1'b1, amount: SecIndexW'(amount)};
      send_cmd(command);
      // The bank adds the host's amount at the next epoch boundary
      if (pilot) begin
        plant[c].pilot_sec_index = (index + amount) % length;
        plant[c].pilot_sync = 1;
      end else begin
        plant[c].data_sec_index = (index + amount) % length;
        plant[c].data_sync = 1;
      end
      slips_before[c] = slips_seen[c];
    end
    adaptive_run_to(epochs);
    for (int c = 0; c < 3; c++) begin
      real cn0;
      bit valid;
      logic [31:0] word;
      bit aligned = sec_aligned(c, c != 2);
      read_lock_state(c, cn0, valid, word);
      $display("sec_sync_host: channel %0d: secondary sync %0d, aligned %0d, %0d slips before and %0d after the host correction; %s",
               c, word[19], aligned, slips_before[c], slips_seen[c] - slips_before[c], sequence_text(c));
      check(slips_seen[c] == slips_before[c], $sformatf("channel %0d: no slip after the host correction", c));
      check(word[19] && aligned, $sformatf("channel %0d: secondary sync %0d and aligned %0d after the host correction", c,
                                            word[19], aligned));
    end
    adaptive_report();
  endtask

  // Fraction of the epochs in which the carrier is over 50 Hz off, so that the prompt holds
  // no signal, and phase lock is claimed all the same
  function automatic real false_claims(int c, output int off_epochs);
    int claims = 0;
    off_epochs = 0;
    for (int k = 0; k < freq_trace[c].size() && k < status_trace[c].size(); k++) begin
      if (freq_trace[c][k] > 50.0 || freq_trace[c][k] < -50.0) begin
        off_epochs++;
        if (status_trace[c][k][1]) claims++;
      end
    end
    return (off_epochs == 0) ? 0.0 : real'(claims) / real'(off_epochs);
  endfunction

  // Starts at 25, 27 and 30 dB-Hz, 1 Hz off: phase lock claimed and the channel adaptive
  task automatic test_weak_start();
    real levels[3] = '{25.0, 27.0, 30.0};
    adaptive_init();
    for (int c = 0; c < 3; c++) begin
      adaptive_start(c, SignalGpsCa, levels[c], 1, 1.0, 0, 20);
      plant[c].bit_offset = 5 + 4 * c;
    end
    run_all(3, 8000);
    for (int c = 0; c < 3; c++) begin
      logic [31:0] last = status_trace[c][$];
      int lock_at = first_epoch_with(c, 1);
      $display("weak_start: %.0f dB-Hz: %s; phase lock first at epoch %0d, %.2f of the last 2 s in lock, final T %0d, |df| %0.3f Hz",
               levels[c], sequence_text(c), lock_at, lock_fraction(c, 6000, 7999), status_t(last), final_freq_error(c, 500));
      check(lock_at >= 0 && lock_fraction(c, 6000, 7999) > 0.9,
            $sformatf("%.0f dB-Hz: phase lock held over the last 2 s (%.2f)", levels[c], lock_fraction(c, 6000, 7999)));
      check(status_mode(last) == 3 && !visited(c, lgn_track_pkg::ChanModeLost),
            $sformatf("%.0f dB-Hz: adaptive at the end, never lost (%s)", levels[c], sequence_text(c)));
      check(final_freq_error(c, 500) < 2.0, $sformatf("%.0f dB-Hz: frequency held", levels[c]));
      begin
        int off_epochs;
        real claimed = false_claims(c, off_epochs);
        $display("weak_start: %.0f dB-Hz: phase lock claimed in %.2f of the %0d epochs over 50 Hz off", levels[c], claimed, off_epochs);
        check(claimed <= 0.05, $sformatf("%.0f dB-Hz: no phase lock claimed without a signal (%.2f of %0d epochs)", levels[c],
                                         claimed, off_epochs));
      end
    end
    adaptive_report();
  endtask

  // Half cycles that the loop's phase error moves over a window, from means of 100 epochs
  function automatic int half_cycles_slipped(int c, int first, int last);
    int slips = 0;
    real previous = 0.0;
    for (int b = first; b + 100 <= last + 1 && b + 100 <= phase_trace[c].size(); b += 100) begin
      real mean = 0.0;
      for (int k = b; k < b + 100; k++) mean += phase_trace[c][k] / 100.0;
      if (b > first) slips += $rtoi((mean - previous) * 2.0 + ((mean > previous) ? 0.5 : -0.5)) * ((mean > previous) ? 1 : -1);
      previous = mean;
    end
    return slips;
  endfunction

  // A loop at 20 dB-Hz slips: the detector must not claim lock, and the channel leaves Adaptive
  task automatic test_weak_slip();
    logic [31:0] last;
    int slips;
    adaptive_init();
    adaptive_start(0, SignalGpsCa, 40.0, 1, 1.0, 0, 20);
    run_all(1, 3000);
    plant[0].set_cn0(20.0, 1);
    run_all(1, 2500);
    last = status_trace[0][$];
    slips = half_cycles_slipped(0, 4000, 5499);
    $display("weak_slip: %s; %0d half cycles slipped and phase lock in %.2f of the last 1.5 s at 20 dB-Hz, final mode %s",
             sequence_text(0), slips, lock_fraction(0, 4000, 5499), mode_name(status_mode(last)));
    check(visited(0, lgn_track_pkg::ChanModeAdaptive), "adaptive before the drop");
    check(slips > 0, "the loop slips at 20 dB-Hz");
    check(lock_fraction(0, 4000, 5499) < 0.1, "phase lock not claimed while the loop slips");
    check(status_mode(last) != 3, "the slipping channel leaves adaptive");
    adaptive_report();
  endtask

  // Re-entries that time out back into Fallback, outside a window of epochs
  function automatic int failed_reentries(int c, int skip_from, int skip_to);
    int n = 0;
    for (int k = 0; k + 1 < mode_sequence[c].size(); k++)
      if (mode_sequence[c][k] == int'(lgn_track_pkg::ChanModeReentry) && mode_sequence[c][k + 1] == int'(lgn_track_pkg::ChanModeFallback)
          && (mode_epoch[c][k + 1] < skip_from || mode_epoch[c][k + 1] >= skip_to)) n++;
    return n;
  endfunction

  // Re-entry at 40 dB-Hz must hold: no re-entry falls back again while the signal is at
  // 40 dB-Hz, before or after a 300 ms fade, and none after the fade has been recovered
  task automatic test_reentry_hold();
    int fade_end = 3300;
    int fallbacks, failed;
    adaptive_init();
    adaptive_start(0, SignalGpsCa, 40.0, 1, 1.0, 0, 20);
    plant[0].bit_offset = 9;
    run_all(1, 3000);
    plant[0].set_cn0(10.0, 1);
    run_all(1, 300);
    plant[0].set_cn0(40.0, 1);
    run_all(1, 6000);
    fallbacks = count_after(0, lgn_track_pkg::ChanModeFallback, fade_end + 1000);
    failed = failed_reentries(0, 3000, fade_end + 1000);
    $display("reentry_hold: %s; %0d re-entries at 40 dB-Hz fell back, %0d fall-backs from 1 s after the fade, lock in %.2f of the last 3 s, final T %0d",
             sequence_text(0), failed, fallbacks, lock_fraction(0, 6300, 9299), status_t(status_trace[0][$]));
    check(visited_after(0, lgn_track_pkg::ChanModeReentry, 3000), "the channel passes through re-entry");
    check(!visited_after(0, lgn_track_pkg::ChanModePllStart, 3000), "re-entry does not use the start-up loop");
    check(failed == 0, "no re-entry at 40 dB-Hz falls back again");
    check(fallbacks == 0, "no fall-back once re-entry has ended at 40 dB-Hz");
    check(status_mode(status_trace[0][$]) == 3 && lock_fraction(0, 6300, 9299) > 0.95, "adaptive and locked at the end");
    check(status_trace[0][$][3], "bit sync kept");
    adaptive_report();
  endtask

  // A synchronized L5 pilot in Adaptive meets a 30 Hz step and then 515 Hz/s for 2 s: it loses
  // lock, runs the FLL in Fallback on intervals as long as sync allows, and ends in Adaptive
  task automatic test_ramp_515_pilot();
    int fallback_t;
    adaptive_init();
    adaptive_start(0, SignalL5, 40.0, 1, 1.0, 1, 1, 6);
    plant[0].traj.add_step(3.0, 30.0);
    plant[0].traj.add_jerk(3.0, 51500.0);
    plant[0].traj.add_jerk(3.01, 0.0);
    plant[0].traj.add_jerk(5.0, -51500.0);
    plant[0].traj.add_jerk(5.01, 0.0);
    run_all(1, 9000);
    fallback_t = largest_t(0, 3000, 8999, int'(lgn_track_pkg::ChanModeFallback));
    $display("ramp_515_pilot: %s; largest T in Fallback %0d, |df| %0.3f Hz over the last 500 epochs, secondary sync %0d",
             sequence_text(0), fallback_t, final_freq_error(0, 500), status_trace[0][$][4]);
    check(visited_after(0, lgn_track_pkg::ChanModeFallback, 3000), "the step and ramp break phase lock");
    check(fallback_t > 1, "the Fallback FLL uses intervals above one epoch on the synchronized pilot");
    check(fallback_t <= 20, "the Fallback half-interval stays within 10 ms");
    check(mode_sequence[0][$] == 3 && !visited(0, lgn_track_pkg::ChanModeLost), "adaptive at the end, never lost");
    check(final_freq_error(0, 500) < 2.0, "the channel follows the ramp's end");
    adaptive_report();
  endtask

  // The bank's secondary index is moved by 7 chips after sync: the watch clears the sync, T
  // returns to one epoch and the search finds the new offset without the host
  task automatic test_sec_wrong_offset();
    logic [31:0] word;
    real cn0;
    bit valid;
    int t_one = 0;
    adaptive_init();
    adaptive_start(0, SignalL5, 40.0, 1, 1.0, 1, 1, 4);
    run_all(1, 3000);
    read_lock_state(0, cn0, valid, word);
    check(word[19], "secondary sync before the shift");
    plant[0].pilot_sec_true_offset = (plant[0].pilot_sec_true_offset + 7) % 20;
    run_all(1, 5000);
    for (int k = 3000; k < status_trace[0].size(); k++) if (status_t(status_trace[0][k]) == 1) t_one++;
    read_lock_state(0, cn0, valid, word);
    $display("sec_wrong_offset: %s; %0d sync clears, %0d epochs at T = 1 after the shift, secondary sync %0d, aligned %0d, final T %0d",
             sequence_text(0), sync_clears[0], t_one, word[19], sec_aligned(0, 1), status_t(status_trace[0][$]));
    check(sync_clears[0] > 0, "the wrong offset clears secondary sync");
    check(t_one > 0, "T returns to one epoch");
    check(word[19] && sec_aligned(0, 1), "secondary sync found again at the new offset");
    check(status_mode(status_trace[0][$]) == 3, "adaptive at the end");
    adaptive_report();
  endtask

  // The data bits move by 7 epochs after bit sync: the watch clears it and the histogram finds
  // the new phase without the host
  task automatic test_bit_wrong_phase();
    logic [31:0] word;
    real cn0;
    bit valid;
    int t_one = 0;
    int want;
    adaptive_init();
    adaptive_start(0, SignalGpsCa, 40.0, 1, 1.0, 0, 20);
    plant[0].bit_offset = 3;
    run_all(1, 3000);
    read_lock_state(0, cn0, valid, word);
    check(word[18], "bit sync before the shift");
    plant[0].bit_offset = 10;
    want = (20 - plant[0].bit_offset % 20) % 20;
    run_all(1, 7000);
    for (int k = 3000; k < status_trace[0].size(); k++) if (status_t(status_trace[0][k]) == 1) t_one++;
    read_lock_state(0, cn0, valid, word);
    $display("bit_wrong_phase: %s; %0d sync clears, %0d epochs at T = 1 after the shift, bit sync %0d phase %0d (truth %0d), final T %0d",
             sequence_text(0), sync_clears[0], t_one, word[18], word[28:24], want, status_t(status_trace[0][$]));
    check(sync_clears[0] > 0, "the wrong bit phase clears bit sync");
    check(t_one > 0, "T returns to one epoch");
    check(word[18] && int'(word[28:24]) == want, "bit sync found again at the new phase");
    check(status_mode(status_trace[0][$]) == 3, "adaptive at the end");
    adaptive_report();
  endtask

  // A data component with one-epoch symbols (bit period 0 or 1) has no bit sync, so every
  // interval must stay at one epoch. The lock unit's waits are cut: C/N0 valid after a window
  // of 2^4 epochs, 10 ms of FLL time in PullIn, a 5 ms hold in PllStart, NL = 2 and b = 6.
  task automatic test_data_one_epoch();
    // PullIn: two meter windows, W_pull at T = 1 and 8 epochs for the sets and the hold result
    localparam int PllStartBound = 2 * 16 + 10 + 8;
    // PllStart: NL intervals, a claim within the detector's time constant 2^b, then W_hold
    localparam int AdaptiveBound = PllStartBound + 2 + 64 + 5;
    localparam int Epochs = 600;
    int bit_period = 0;
    int pll_start_at, adaptive_at;
    int long_intervals = 0;
    logic [31:0] events, takes, drops;
    void'($value$plusargs("BIT_PERIOD=%d", bit_period));
    watchdog_cycles = 4000000;
    adaptive_init();
    gain_write(gain_model_pkg::CtrlAddr, GainCtrlReset | 32'h1);
    reg_write(Cn0CfgAddr, 32'd4);
    reg_write(RegionLock + 20'h44, 32'd0);
    reg_write(RegionLock + 20'h2C, 32'd10);
    reg_write(RegionLock + 20'h3C, 32'd5);
    reg_write(RegionLock + 20'h10, 32'h0206);
    adaptive_start(0, SignalGpsCa, 56.0, 1, 5.0, 0, bit_period);
    plant[0].epochs_per_bit = (bit_period < 2) ? 1 : bit_period;
    // The model's GPS C/A template has 20-epoch bits
    if (lockstep[0] != null) lockstep[0].m.prm.period = plant[0].epochs_per_bit;
    run_all(1, Epochs);

    pll_start_at = first_entry(0, lgn_track_pkg::ChanModePllStart);
    adaptive_at = first_entry(0, lgn_track_pkg::ChanModeAdaptive);
    foreach (status_trace[0][k]) if (status_t(status_trace[0][k]) > 1) long_intervals++;
    reg_read(chan_addr(0, GainEventsOffset), events);
    reg_read(GainTakeAddr, takes);
    reg_read(GainDropAddr, drops);
    $display("data_one_epoch: bit period %0d: %s; GAIN_EVENTS 0x%02x, %0d sets taken and %0d dropped, %0d pull-in sets with a running FLL, %0d epochs with T above 1",
             bit_period, sequence_text(0), events[4:0], takes[15:0], drops[15:0], pullin_fll_sets[0], long_intervals);
    check(events[0] && !events[3], $sformatf("sets taken and none dropped by T (GAIN_EVENTS 0x%02x)", events[4:0]));
    check(pullin_fll_sets[0] > 0, "the gain unit sends pull-in sets with a running FLL");
    check(pll_start_at >= 0 && pll_start_at <= PllStartBound,
          $sformatf("PllStart from epoch %0d, the bound is %0d", pll_start_at, PllStartBound));
    check(adaptive_at >= 0 && adaptive_at <= AdaptiveBound,
          $sformatf("Adaptive from epoch %0d, the bound is %0d", adaptive_at, AdaptiveBound));
    check(mode_sequence[0][$] == 3 && !visited(0, lgn_track_pkg::ChanModeFallback)
          && !visited(0, lgn_track_pkg::ChanModeLost), "the channel stays adaptive");
    if (bit_period < 2) check(long_intervals == 0, "no interval sums across a symbol edge");
    adaptive_report();
  endtask

  task automatic run_review_test(string name, output bit known);
    known = 1;
    case (name)
      "sec_sync_host": fork test_sec_sync_host(); join
      "weak_start": fork test_weak_start(); join
      "weak_slip": fork test_weak_slip(); join
      "reentry_hold": fork test_reentry_hold(); join
      "ramp_515_pilot": fork test_ramp_515_pilot(); join
      "sec_wrong_offset": fork test_sec_wrong_offset(); join
      "bit_wrong_phase": fork test_bit_wrong_phase(); join
      "data_one_epoch": fork test_data_one_epoch(); join
      default: known = 0;
    endcase
  endtask
