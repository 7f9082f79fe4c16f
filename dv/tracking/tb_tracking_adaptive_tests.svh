// Tests of tb_tracking in adaptive operation, included in the module

  localparam logic [31:0] GainCtrlReset = 32'h8200_2000;
  // The pull-in FLL runs no loop before C/N0 is valid (NS of CN0_CFG, 256 ms at reset), and
  // only its running intervals count towards PULLIN_TIME (75 ms)
  localparam int PullInFloorMs = 256 + 75;

  // Runs every started channel to its target and waits for the last updates and gain sets
  task automatic adaptive_run_to(int epochs[$]);
    foreach (epochs[c]) if (epochs[c] > 0) run_epochs(c, epochs[c]);
    @(posedge clk);
    while (plant_busy()) @(posedge clk);
    repeat (adaptive_gap + 200) @(posedge clk);
  endtask

  task automatic run_all(int channels, int epochs);
    int list[$];
    for (int c = 0; c < channels; c++) list.push_back(epochs);
    adaptive_run_to(list);
  endtask

  // C/N0 target: five signals at 25 to 45 dB-Hz, read after one second. The channels run in
  // host operation with a fixed 5 Hz PLL, so that the figure is the estimator's and not the
  // mode machine's. E1 and L5 start with both sources on and LOCK_CFG.ONE clear, so their meter
  // takes both components and reports the C/N0 of one. The plant gives each component the
  // level's C/N0, which is therefore the truth for every kind.
  task automatic test_cn0_target();
    real levels[5] = '{25.0, 30.0, 35.0, 40.0, 45.0};
    string names[5] = '{"GPS C/A", "E1 data", "E1 pilot, no secondary sync", "E1 pilot, secondary sync", "L5 pilot"};
    int epochs[$];
    real worst = 0.0;
    adaptive_init();
    for (int kind = 0; kind < 5; kind++) begin
      for (int level = 0; level < 5; level++) begin
        int c = 5 * kind + level;
        case (kind)
          0: host_start(c, SignalGpsCa, levels[level], 0, 20);
          1: host_start(c, SignalE1, levels[level], 0, 1);
          2: host_start(c, SignalE1, levels[level], 1, 1, 7);
          3: host_start(c, SignalE1, levels[level], 1, 1, 0, 1);
          default: host_start(c, SignalL5, levels[level], 1, 1, 0, 1);
        endcase
        plant[c].bit_offset = 3 * c;
        epochs.push_back((kind >= 1 && kind <= 3) ? 250 : 1000);
      end
    end
    adaptive_run_to(epochs);
    for (int kind = 0; kind < 5; kind++) begin
      for (int level = 0; level < 5; level++) begin
        int c = 5 * kind + level;
        real cn0;
        bit valid;
        logic [31:0] word;
        real error_db;
        read_lock_state(c, cn0, valid, word);
        error_db = cn0 - levels[level];
        if ((error_db < 0.0 ? -error_db : error_db) > worst) worst = (error_db < 0.0) ? -error_db : error_db;
        $display("cn0_target: %-28s truth %4.1f dB-Hz: estimate %6.3f dB-Hz after 1 s (%s, error %0.3f dB)",
                 names[kind], levels[level], cn0, valid ? "valid" : "NOT VALID", error_db);
        check(valid, $sformatf("%s at %0.1f dB-Hz: C/N0 not valid after 1 s", names[kind], levels[level]));
        check(error_db <= 1.0 && error_db >= -1.0,
              $sformatf("%s at %0.1f dB-Hz: estimate %0.3f dB-Hz", names[kind], levels[level], cn0));
      end
    end
    $display("cn0_target: worst error %0.3f dB", worst);
    adaptive_report();
  endtask

  // Start of a strong channel: pull-in, FLL-assisted PLL at start-up values, adaptive. The
  // GAIN_CTRL of adaptive_init gives a three-state entry set, which settles in about 1.8 s on
  // the E1 channel at T = 20 ms. PllStart holds the channel under phase lock for that long, so
  // the run lasts 6 s.
  task automatic test_mode_sequence();
    int want[3] = '{1, 2, 3};
    adaptive_init();
    adaptive_start(0, SignalGpsCa, 40.0, 1, 5.0, 0, 20);
    adaptive_start(1, SignalE1, 40.0, 1, 3.0, 1, 1, 4);
    adaptive_start(2, SignalL5, 40.0, 1, 5.0, 1, 1, 9);
    begin
      int epochs[$] = '{6000, 1500, 6000};
      adaptive_run_to(epochs);
    end
    for (int c = 0; c < 3; c++) begin
      bit ok = (mode_sequence[c].size() == 3);
      logic [31:0] last = status_trace[c][$];
      for (int k = 0; k < 3 && k < mode_sequence[c].size(); k++) if (mode_sequence[c][k] != want[k]) ok = 0;
      $display("mode_sequence: channel %0d: %s; final T %0d, phase lock %0d, bit sync %0d, |df| %0.3f Hz over the last 100 epochs",
               c, sequence_text(c), status_t(last), last[1], last[3], final_freq_error(c, 100));
      check(ok, $sformatf("channel %0d mode sequence %s", c, sequence_text(c)));
      check(mode_sequence[c].size() < 2 || mode_epoch[c][1] * ((c == 1) ? 4 : 1) >= PullInFloorMs,
            $sformatf("channel %0d left pull-in before C/N0 was valid for PULLIN_TIME", c));
      check(status_mode(last) == 3 && last[1], $sformatf("channel %0d not adaptive and phase locked at the end", c));
      check(final_freq_error(c, 100) < 2.0, $sformatf("channel %0d ends %0.3f Hz off", c, final_freq_error(c, 100)));
    end
    adaptive_report();
  endtask

  // Bit sync by histogram at 25 dB-Hz, at four bit phases, read from the lock unit's own
  // state. The channels run a fixed 5 Hz PLL in host operation.
  task automatic test_bit_sync_25();
    int offsets[4] = '{0, 7, 13, 19};
    adaptive_init();
    for (int c = 0; c < 4; c++) begin
      host_start(c, SignalGpsCa, 25.0, 0, 20);
      plant[c].bit_offset = offsets[c];
    end
    run_all(4, 8000);
    for (int c = 0; c < 4; c++) begin
      real cn0;
      bit valid;
      logic [31:0] word;
      int want = (20 - offsets[c] % 20) % 20;
      read_lock_state(c, cn0, valid, word);
      $display("bit_sync_25: channel %0d, bit offset %0d: bit sync %0d after %0.1f s, phase %0d (truth %0d)",
               c, offsets[c], word[18], real'(phase_trace[c].size()) / 1000.0, word[28:24], want);
      check(word[18] && int'(word[28:24]) == want, $sformatf("channel %0d bit sync %0d phase %0d, truth %0d", c, word[18], word[28:24], want));
    end
    adaptive_report();
  endtask

  // C/N0 falls to 15 dB-Hz for 0.7 s and comes back at 30 dB-Hz. The presence test marks the
  // channel absent, so it coasts through the dip. A channel that loses its claim on the way
  // falls back and comes back through re-entry, never through the start-up values, and must
  // be in Adaptive again within the 9 s bound of the step case.
  task automatic test_cn0_dip();
    localparam int Settle = 3000;
    localparam int Dip = 700;
    localparam int Recover = 9500;
    int first_adaptive = -1;
    int absent_reads = 0;
    int adaptive_before;
    bit start_again = 0;
    bit reentry_after_fallback = 1;
    logic [31:0] word;
    real cn0;
    bit valid;
    watchdog_cycles = 8000000;
    adaptive_init();
    adaptive_start(0, SignalGpsCa, 40.0, 1, 2.0, 0, 20);
    run_all(1, Settle);
    adaptive_before = mode_sequence[0][$];
    plant[0].set_cn0(15.0, 1);

    // Presence, read every 50 epochs against its 100 ms window
    for (int part = 0; part < Dip / 50; part++) begin
      run_all(1, 50);
      read_lock_state(0, cn0, valid, word);
      if (word[29]) absent_reads++;
    end
    plant[0].set_cn0(30.0, 1);
    run_all(1, Recover);

    foreach (mode_sequence[0][k]) begin
      if (mode_sequence[0][k] == 3 && first_adaptive < 0) first_adaptive = k;
      if (first_adaptive >= 0 && k > first_adaptive && mode_sequence[0][k] == 2) start_again = 1;
      if (mode_sequence[0][k] == int'(lgn_track_pkg::ChanModeFallback) && k + 1 < mode_sequence[0].size()
          && !(mode_sequence[0][k + 1] inside {int'(lgn_track_pkg::ChanModeReentry), int'(lgn_track_pkg::ChanModeLost)}))
        reentry_after_fallback = 0;
    end
    read_lock_state(0, cn0, valid, word);
    $display("cn0_dip: %s; absent in %0d of %0d reads during the dip, final C/N0 %0.2f dB-Hz, T %0d, |df| %0.3f Hz",
             sequence_text(0), absent_reads, Dip / 50, cn0, status_t(status_trace[0][$]), final_freq_error(0, 200));
    check(adaptive_before == 3, "the channel is adaptive before the dip");
    check(absent_reads > 0, "the presence test marks the channel absent during the dip");
    check(mode_sequence[0][$] == 3, "the channel is adaptive 9.5 s after the dip");
    check(!start_again, "re-entry does not pass through the start-up values");
    check(reentry_after_fallback, "recovery from fallback passes through re-entry");
    check(!visited(0, lgn_track_pkg::ChanModeLost), "a 0.7 s dip does not lose the channel");
    check(word[18], "bit sync held at the end");
    check(final_freq_error(0, 200) < 2.0, "locked again after the dip");
    adaptive_report();
  endtask

  // C/N0 at 10 dB-Hz for 6 s: lost, open loop, then stopped
  task automatic test_lost_stop();
    logic [31:0] word;
    real cn0;
    bit valid;
    int updates_at_lost;
    adaptive_init();
    adaptive_start(0, SignalGpsCa, 40.0, 1, 2.0, 0, 20);
    run_all(1, 2000);
    // The meter's signal sum decays with a time constant of 2^A epochs (1.024 s), so from
    // 40 dB-Hz it reads below LOST_CN0 about 4.7 s after the drop (the ratio of 10 must fall
    // to 0.1 over the 0.01 that remains), and LOST_TIME counts from then
    plant[0].set_cn0(10.0, 1);
    run_all(1, 6300);
    updates_at_lost = adaptive_updates;
    run_all(1, 500);
    begin
      real sum = 0.0, top = 0.0;
      int n = 0, high = 0;
      for (int k = 5000; k < status_trace[0].size(); k++) begin
        real cn0 = real'(status_trace[0][k][31:24]) / 4.0;
        sum += cn0;
        n++;
        if (cn0 > top) top = cn0;
        if (cn0 >= 20.0) high++;
      end
      $display("lost_stop: C/N0 of the lock status word 3 to 5 s after the drop to 10 dB-Hz: mean %0.2f dB-Hz, largest %0.2f dB-Hz, %0d of %0d epochs at 20 dB-Hz or more",
               sum / real'(n), top, high, n);
    end
    reg_read(lock_addr(0, LockEventsOffset), word);
    $display("lost_stop: %s; LOCK_EVENTS 0x%03x, %0d updates in the last 500 epochs", sequence_text(0), word[8:0],
             adaptive_updates - updates_at_lost);
    check(mode_sequence[0][$] == 5, "the channel ends lost");
    check(word[7], "LOCK_EVENTS lost bit set");
    check(adaptive_updates == updates_at_lost, "no update once the open-loop set is active");
    check(status_trace[0][$][0] == 1'b0, "loop disabled in the lock status word");
    stop_channel(0);
    repeat (40) @(posedge clk);
    reg_read(lock_addr(0, LockStateOffset), word);
    check(!word[31] && word[22:20] == 3'd0, $sformatf("stopped channel reads LOCK_STATE 0x%08x", word));
    reg_read(chan_addr(0, TrackStatusOffset), word);
    check(!word[24], "tracking shows the channel stopped");
    adaptive_report();
  endtask

  // A weak channel moves T up once bit sync allows it, with the lock unit at its reset values
  task automatic weak_run(string label, real cn0_first, real cn0_last, int epochs);
    int early_t = 0;
    int max_t = 1;
    int sync_epoch;
    adaptive_start(0, SignalGpsCa, cn0_first, 1, 1.0, 0, 20);
    plant[0].bit_offset = 11;
    for (int part = 0; part < 4; part++) begin
      plant[0].set_cn0(cn0_first + (cn0_last - cn0_first) * real'(part) / 3.0, 1);
      run_all(1, epochs / 4);
    end
    sync_epoch = first_epoch_with(0, 3);
    foreach (status_trace[0][k]) begin
      if (!status_trace[0][k][3] && status_t(status_trace[0][k]) > 1) early_t++;
      if (status_t(status_trace[0][k]) > max_t) max_t = status_t(status_trace[0][k]);
    end
    $display("%s: %s; bit sync at epoch %0d, largest T %0d, %0d epochs with T above 1 before bit sync",
             label, sequence_text(0), sync_epoch, max_t, early_t);
    check(early_t == 0, "T stays at one epoch before bit sync");
    check(sync_epoch >= 0 && max_t > 1, "T moves above one epoch once bit sync allows it");
    check(first_epoch_with(0, 1) >= 0, "phase lock claimed");
  endtask

  // Rows that ask for T = 20 ms at any C/N0: before bit sync the unit must give one epoch
  task automatic test_t_before_bit_sync();
    int early_t = 0;
    int sync_epoch;
    adaptive_init();
    for (int r = 0; r < gain_model_pkg::NumRows; r++) begin
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32), gain_model_pkg::real_word(0.0205));
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32 + 4), 0);
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32 + 16), gain_model_pkg::real_word(5.0));
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32 + 20), 0);
    end
    adaptive_start(0, SignalGpsCa, 40.0, 1, 1.0, 0, 20);
    plant[0].bit_offset = 11;
    run_all(1, 4000);
    sync_epoch = first_epoch_with(0, 3);
    foreach (status_trace[0][k]) if (!status_trace[0][k][3] && status_t(status_trace[0][k]) > 1) early_t++;
    $display("t_before_bit_sync: %s; bit sync at epoch %0d, T %0d at the end, %0d epochs with T above 1 before bit sync",
             sequence_text(0), sync_epoch, status_t(status_trace[0][$]), early_t);
    check(early_t == 0, "T stays at one epoch before bit sync");
    check(sync_epoch >= 0 && status_t(status_trace[0][$]) == 20, "T = 20 once bit sync allows it");
    adaptive_report();
  endtask

  task automatic test_weak_adaptive();
    adaptive_init();
    weak_run("weak_adaptive", 30.0, 25.0, 12000);
    adaptive_report();
  endtask

  // Starts channel c in adaptive operation 1 Hz below a carrier of doppler_hz. The start takes
  // its NCO word from the plant's default trajectory of 0 Hz, so the offset carries the Doppler,
  // and the caller puts the trajectory in place before the first epoch.
  task automatic start_near(int c, real cn0, real doppler_hz, bit noise = 1);
    adaptive_start(c, SignalGpsCa, cn0, noise, 1.0 - doppler_hz, 0, 20);
    plant[c].traj = new(0.0, doppler_hz, 0.0, 0.0);
  endtask

  // Epoch of the first entry into a mode, or -1
  function automatic int first_entry(int c, lgn_track_pkg::chan_mode_e m);
    foreach (mode_sequence[c][k]) if (mode_sequence[c][k] == int'(m)) return mode_epoch[c][k];
    return -1;
  endfunction

  // The ramp case of the bounds of adaptive operation: GPS C/A at 40 dB-Hz started 1 Hz off,
  // and 515 Hz/s reached within 10 ms of the start, with every register at reset
  task automatic test_ramp_515();
    localparam int Epochs = 12000;
    localparam int AdaptiveBound = 9500;
    real direction[2] = '{1.0, -1.0};
    watchdog_cycles = 8000000;
    adaptive_init();
    gain_write(gain_model_pkg::CtrlAddr, GainCtrlReset | 32'h1);
    start_near(0, 40.0, 300.0);
    start_near(1, 40.0, -200.0);
    for (int c = 0; c < 2; c++) begin
      plant[c].traj.add_jerk(0.001, direction[c] * 515.0 / 0.01);
      plant[c].traj.add_jerk(0.011, 0.0);
    end
    run_all(2, Epochs);
    for (int c = 0; c < 2; c++) begin
      int adaptive_at = first_entry(c, lgn_track_pkg::ChanModeAdaptive);
      $display("ramp_515: channel %0d: %s; Adaptive from epoch %0d, mean |df| %0.3f Hz and rms phase %0.2f deg over the last 500 epochs",
               c, sequence_text(c), adaptive_at, final_freq_error(c, 500), rms_phase_deg(c, Epochs - 500, Epochs - 1));
      check(adaptive_at >= 0 && adaptive_at <= AdaptiveBound,
            $sformatf("channel %0d in Adaptive from epoch %0d, the bound is 9.5 s", c, adaptive_at));
      check(mode_sequence[c][$] == 3 && !visited(c, lgn_track_pkg::ChanModeLost), $sformatf("channel %0d adaptive at 12 s", c));
      check(final_freq_error(c, 500) < 2.0, $sformatf("channel %0d follows the ramp", c));
      check(count_after(c, lgn_track_pkg::ChanModeFallback, Epochs - 2000) == 0, $sformatf("channel %0d holds Adaptive over the last 2 s", c));
    end
    adaptive_report();
  endtask

  // Boost dynamics on a strong signal: 98 m/s^3 once the channel is in Adaptive, q_a from
  // GAIN_JERK
  task automatic test_boost();
    localparam int Settle = 3000;
    localparam int Boost = 4000;
    int last;
    watchdog_cycles = 6000000;
    adaptive_init();
    gain_write(gain_model_pkg::JerkAddr, 98 * 256);
    start_near(0, 45.0, 500.0);
    run_all(1, Settle);
    check(mode_sequence[0][$] == 3, $sformatf("the channel is adaptive before the boost starts: %s", sequence_text(0)));
    plant[0].traj.add_jerk(plant[0].sample_time(plant[0].next_first), 98.0 / L1Wavelength);
    run_all(1, Boost);
    last = Settle + Boost - 1;
    $display("boost: %s; boost from epoch %0d, final T %0d, rms phase %0.2f deg and mean |df| %0.3f Hz over the last 1000 epochs",
             sequence_text(0), Settle, status_t(status_trace[0][$]), rms_phase_deg(0, last - 999, last), final_freq_error(0, 1000));
    check(mode_sequence[0][$] == 3 && !visited(0, lgn_track_pkg::ChanModeFallback), "the boost channel stays adaptive");
    check(rms_phase_deg(0, last - 999, last) < 15.0, "phase locked under boost dynamics");
    adaptive_report();
  endtask

  // Restart while the gain unit solves for the channel
  task automatic test_restart_solve();
    logic [31:0] word;
    int old_gen;
    adaptive_init();
    adaptive_start(0, SignalGpsCa, 40.0, 1, 2.0, 0, 20, 0, 0, 1);
    run_all(1, 1500);
    $display("restart_solve: before the restart %s", sequence_text(0));
    // A C/N0 step asks for a Kalman solve. The restart follows as soon as it is in flight.
    plant[0].set_cn0(33.0, 1);
    old_gen = int'(generation[0]);
    fork
      run_all(1, 200);
      begin
        do reg_read(gain_chan_addr(0, 20'h04), word);
        while (!word[17]);
        scheduler_paused = 1;
        adaptive_start(0, SignalGpsCa, 40.0, 1, 2.0, 0, 20, 0, 0, 1);
        scheduler_paused = 0;
      end
    join
    run_all(1, 300);
    reg_read(chan_addr(0, TrackStatusOffset), word);
    $display("restart_solve: generation %0d to %0d, %s; TRACK_STATUS 0x%08x", old_gen, generation[0], sequence_text(0), word);
    // No set of the old generation may land: the first 60 epochs run pull-in at one epoch
    for (int k = 0; k < 60 && k < status_trace[0].size(); k++)
      check(status_t(status_trace[0][k]) == 1 && status_mode(status_trace[0][k]) <= 1,
            $sformatf("restarted channel at epoch %0d: T %0d, mode %0d", k, status_t(status_trace[0][k]), status_mode(status_trace[0][k])));
    check(int'(word[23:20]) == int'(generation[0]) && word[24], "running with the new generation");
    adaptive_report();
  endtask

  // Jerk target with the gain unit's own set: 3-state PIF at BN = 18 Hz and T = 1 ms
  task automatic test_jerk_gain();
    int adaptive_from;
    real error_deg;
    adaptive_init();
    for (int r = 0; r < gain_model_pkg::NumRows; r++) begin
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32), 0);
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32 + 16), gain_model_pkg::real_word(18.0));
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32 + 20), 0);
    end
    start_near(0, 45.0, 500.0, 0);
    plant[0].amplitude = 20.0;
    plant[0].fixed_bits = 1;
    plant[0].traj.add_jerk(2.0, 98.0 / L1Wavelength);
    run_all(1, 3500);
    adaptive_from = (mode_sequence[0][$] == 3) ? mode_epoch[0][$] : 3500;
    error_deg = mean_phase_deg(0, 3200, 3499);
    $display("jerk_gain: %s; gain unit set BN 18 Hz, T %0d: steady-state phase error %0.2f deg (target 15.35 deg within 10%%)",
             sequence_text(0), status_t(status_trace[0][$]), error_deg);
    check(adaptive_from <= 2000, "adaptive before the jerk starts");
    error_deg = (error_deg < 0.0) ? -error_deg : error_deg;
    check(error_deg > 0.9 * 15.35 && error_deg < 1.1 * 15.35, $sformatf("jerk error %0.2f deg outside 13.82 to 16.89 deg", error_deg));
    adaptive_report();
  endtask

  // Noise bandwidth of every PIF set that the gain unit produced, over three loop setups
  task automatic test_gain_bandwidth();
    logic [31:0] ctrl[3] = '{32'h2231, 32'h1121, 32'h2011};
    int rc;
    int fd;
    string line;
    int loops = 0;
    bit summary = 0;
    if (gain_file == "") gain_file = "tracking_unit_sets.txt";
    fd = $fopen(gain_file, "w");
    $fclose(fd);
    adaptive_init();
    foreach (ctrl[k]) begin
      gain_write(gain_model_pkg::CtrlAddr, ctrl[k]);
      for (int c = 0; c < 4; c++) adaptive_start(c, (c == 3) ? SignalE1 : SignalGpsCa, 27.0 + 6.0 * real'(c), 1, 2.0, c == 3, (c == 3) ? 1 : 20);
      run_all(4, 1500);
      plant[0].set_cn0(12.0, 1);
      run_all(4, 300);
      plant[0].set_cn0(30.0, 1);
      run_all(4, 700);
      for (int c = 0; c < 4; c++) stop_channel(c);
    end
    rc = $system($sformatf("python3 dv/tracking/check_bandwidth.py %s > %s.out 2>&1", gain_file, gain_file));
    check(rc == 0, $sformatf("noise bandwidth check of the unit's sets exited %0d", rc));
    fd = $fopen({gain_file, ".out"}, "r");
    check(fd != 0, "bandwidth check wrote no output");
    while (fd != 0 && $fgets(line, fd) > 0) begin
      $write("%s", line);
      if (line.substr(0, 4) == "PASS ") loops++;
      else if (line.substr(0, 4) == "FAIL ") check(0, {"bandwidth: ", line});
      else if (line.substr(0, 9) == "bandwidth:") summary = 1;
      else check(0, {"bandwidth: unparsed line ", line});
    end
    if (fd != 0) $fclose(fd);
    check(summary && loops > 0, $sformatf("bandwidth check: %0d loops within 3%%, summary %0d", loops, summary));
    $display("gain_bandwidth: %0d sets of the gain unit, %0d loops within 3%% of their BN", unit_sets, loops);
    adaptive_report();
  endtask

  // A 25 Hz step (1/(2T) at T = 20 ms) on a channel in the adaptive state at T = 20 invites the
  // 180-degree false lock of the two-quadrant discriminator. The FLL must pull the channel back,
  // through the fallback state of the mode machine, since adaptive sets carry no FLL.
  task automatic test_false_lock_mode();
    int step_epoch;
    int false_epochs = 0;
    adaptive_init();
    for (int r = 0; r < gain_model_pkg::NumRows; r++) begin
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32), gain_model_pkg::real_word(0.0205));
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32 + 4), 0);
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32 + 16), gain_model_pkg::real_word(5.0));
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32 + 20), 0);
    end
    adaptive_start(0, SignalGpsCa, 45.0, 1, 0.0, 0, 20);
    plant[0].bit_offset = 0;
    run_all(1, 4000);
    step_epoch = phase_trace[0].size();
    plant[0].traj.add_step(plant[0].sample_time(plant[0].next_first), 25.0);
    run_all(1, 6000);
    foreach (status_trace[0][k]) if (k >= step_epoch && status_trace[0][k][2]) false_epochs++;
    $display("false_lock_mode: %s; T before the step %0d, %0d epochs flagged as false lock after it, mean |df| %0.3f Hz over the last 500 epochs",
             sequence_text(0), status_t(status_trace[0][step_epoch - 1]), false_epochs, final_freq_error(0, 500));
    check(status_t(status_trace[0][step_epoch - 1]) == 20, "the channel runs T = 20 before the step");
    check(final_freq_error(0, 500) < 1.0, "the false lock is corrected");
    check(mode_sequence[0][$] == 3, "the channel ends adaptive");
    adaptive_report();
  endtask

  // The 30 dB-Hz jitter target on a set from the gain unit. A helper channel at 45 dB-Hz brings
  // the unit to a 3-state PIF set at T = 20 ms and BN = 10 Hz. The jitter channels then run that
  // set in host operation, and the floating-point loop runs the model's real gains for it.
  function automatic gain_t unit_gain(lgn_track_pkg::gain_t g);
    gain_t value;
    value.mantissa = int'(g.mant);
    value.exponent = int'(g.expo);
    return value;
  endfunction

  task automatic test_jitter_gain();
    loop_design_t d = test_plans::test_plan("jitter_30dbhz", 0, assist_states, assist_bw);
    gain_values_t planned = trk_gain_design::design_values(d);
    int helper = 20;
    adaptive_init();
    for (int r = 0; r < gain_model_pkg::NumRows; r++) begin
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32), gain_model_pkg::real_word(0.0205));
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32 + 4), 0);
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32 + 16), gain_model_pkg::real_word(10.0));
      gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32 + 20), 0);
    end
    gain_write(gain_model_pkg::DllPropAddr, gain_word(gain_from_real(planned.dp)));
    gain_write(gain_model_pkg::DllIntAddr, gain_word(gain_from_real(planned.di)));
    capture_chan = helper;
    capture_t = 20;
    adaptive_start(helper, SignalGpsCa, 45.0, 1, 0.0, 0, 20);
    run_epochs(helper, 4000);
    @(posedge clk);
    while (plant_busy() && !captured) @(posedge clk);
    check(captured, "the gain unit made a T = 20 set for the helper channel");
    stop_channel(helper);
    target_epochs[helper] = sent_epochs[helper];
    gain_write(gain_model_pkg::CtrlAddr, 0);
    repeat (2000) @(posedge clk);
    adaptive_run = 0;
    if (!captured) return;

    jitter_set = open_loop_set();
    jitter_set.t = int'(captured_result.set.t);
    jitter_set.mode = int'(captured_result.set.mode);
    jitter_set.pll_states = int'(captured_result.set.pll_states);
    jitter_set.fll_states = int'(captured_result.set.fll_states);
    jitter_set.enable = captured_result.set.enable;
    jitter_set.gc = unit_gain(captured_result.set.gc);
    jitter_set.gf = unit_gain(captured_result.set.gf);
    jitter_set.gr = unit_gain(captured_result.set.gr);
    jitter_set.dp = unit_gain(captured_result.set.dp);
    jitter_set.di = unit_gain(captured_result.set.di);
    // Real gains of the same set, from the gain model: 3-state PIF at 10 Hz and 20 ms
    begin
      gain_model_pkg::gain_expect_t ideal = '{default: 0};
      void'(gmodel.pif(gain_model_pkg::FormPll3, 10.0, 20.0 * plant[helper].epoch_seconds(), ideal));
      jitter_values = '{gc: ideal.gc, gf: ideal.gf, gr: ideal.gr, hf: 0.0, hr: 0.0, dp: planned.dp,
                        di: planned.di};
    end
    $display("jitter_gain: gain unit set T %0d, BN %0.3f Hz, Gc %g, Gf %g, Gr %g (model %g, %g, %g)",
             captured_result.set.t, real'(captured_result.bn) / 256.0, gain_value(jitter_set.gc),
             gain_value(jitter_set.gf), gain_value(jitter_set.gr), jitter_values.gc, jitter_values.gf,
             jitter_values.gr);
    jitter_from_unit = 1;
    test_jitter();
  endtask

  `include "tb_tracking_review_tests.svh"
  `include "tb_tracking_loop_tests.svh"

  // Tests of adaptive operation, by name; returns 0 for a name it does not know
  task automatic run_adaptive_test(string name, output bit known);
    known = 1;
    case (name)
      "cn0_target": fork test_cn0_target(); join
      "mode_sequence": fork test_mode_sequence(); join
      "bit_sync_25": fork test_bit_sync_25(); join
      "sec_sync": fork test_sec_sync(); join
      "cn0_dip": fork test_cn0_dip(); join
      "lost_stop": fork test_lost_stop(); join
      "t_before_bit_sync": fork test_t_before_bit_sync(); join
      "weak_adaptive": fork test_weak_adaptive(); join
      "ramp_515": fork test_ramp_515(); join
      "boost": fork test_boost(); join
      "restart_solve": fork test_restart_solve(); join
      "jerk_gain": fork test_jerk_gain(); join
      "gain_bandwidth": fork test_gain_bandwidth(); join
      "false_lock_mode": fork test_false_lock_mode(); join
      "jitter_gain": fork test_jitter_gain(); join
      default: begin
        run_review_test(name, known);
        if (!known) run_loop_test(name, known);
      end
    endcase
  endtask
