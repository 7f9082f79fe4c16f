// Aiding tests of tb_tracking, included in the module

  // Bounds of the aiding checks
  localparam real AidPhaseLimitDeg = 45.0;
  localparam real AidJitterLimitDeg = 15.0;
  localparam real AidFreqStepLimitHz = 15.0;
  localparam real AidRateStepLimitHzps = 50.0;

  int jerks_sent = 0;
  lgn_track_pkg::aid_jerk_t jerk_word;
  int jerk_chan;
  gain_model_pkg::gain_expect_t jerk_expect;

  // Aided jerks reach tracking one a cycle, in the order the plants took their commands. In
  // adaptive operation the gain model hears them too. A jerk alone asks for a level check,
  // which sends a set only when the level moves, and a full solve already waiting stays one.
  always @(negedge clk) begin
    if (jerk_queue.size() > 0) begin
      jerk_word.chan = jerk_queue[0].chan;
      jerk_word.jerk = jerk_queue[0].jerk;
      jerk_chan = int'(jerk_word.chan);
      void'(jerk_queue.pop_front());
      aid_jerk <= jerk_word;
      aid_jerk_valid <= 1'b1;
      jerks_sent++;
      if (adaptive_run && gmodel.jerk(jerk_word) && !gain_hold[jerk_chan]
          && gmodel.level_moves(jerk_chan, jerk_expect)) begin
        gain_pending[jerk_chan] = jerk_expect;
        gain_hold[jerk_chan] = 1;
        gain_hold_since[jerk_chan] = cycle;
      end
    end else begin
      aid_jerk_valid <= 1'b0;
    end
  end

  // Half-cycle slips of the phase error against the half cycle the loop held at epoch first.
  // The phase discriminator is a Costas one, so either half is a lock.
  function automatic int count_slips(int c, int first, int last);
    real reference = $floor(2.0 * phase_trace[c][first] + 0.5) / 2.0;
    int slips = 0;
    for (int k = first; k <= last && k < phase_trace[c].size(); k++) begin
      real offset = phase_trace[c][k] - reference;
      if (offset > 0.25 || offset < -0.25) begin
        slips++;
        reference = $floor(2.0 * phase_trace[c][k] + 0.5) / 2.0;
      end
    end
    return slips;
  endfunction

  // Epoch of the dump that holds a sample
  function automatic int epoch_of_sample(int c, longint index);
    return int'((index - plant[c].start_index - 8) / longint'(plant[c].samples_per_epoch));
  endfunction

  // Updates dropped at the bank, recounted from the fold log: an update is dropped when the
  // aiding state at its sample, after every fold up to and including that sample, is not its own
  function automatic int predicted_stale(int c);
    int count = 0;
    foreach (plant[c].update_log[u]) begin
      bit on = 0;
      foreach (plant[c].folds[k]) if (plant[c].folds[k].at <= plant[c].update_log[u].at) on = plant[c].folds[k].on_after;
      if (on != plant[c].update_log[u].aid_on) count++;
    end
    return count;
  endfunction

  // Totals kept at every enable and disable, and the steps the applied updates make in them
  function automatic void check_continuity(int c, int from_epoch, output real worst_freq,
                                           output real worst_rate);
    worst_freq = 0.0;
    worst_rate = 0.0;
    foreach (plant[c].folds[k]) begin
      aid_fold_t fold = plant[c].folds[k];
      if (fold.on_before == fold.on_after) continue;
      check(fold.freq_after == fold.freq_before && fold.rate_after == fold.rate_before,
            $sformatf("channel %0d fold at sample %0d steps the total by %0.6f Hz and %0.6f Hz/s", c,
                      fold.at, (fold.freq_after - fold.freq_before) * SampleRate,
                      (fold.rate_after - fold.rate_before) * SampleRate * SampleRate));
    end
    foreach (plant[c].update_log[u]) begin
      update_record_t record = plant[c].update_log[u];
      real freq = record.freq_step * SampleRate;
      real rate = record.rate_step * SampleRate * SampleRate;
      if (!record.applied || epoch_of_sample(c, record.at) < from_epoch) continue;
      if (freq < 0.0) freq = -freq;
      if (rate < 0.0) rate = -rate;
      if (freq > worst_freq) worst_freq = freq;
      if (rate > worst_rate) worst_rate = rate;
      check(freq < AidFreqStepLimitHz && rate < AidRateStepLimitHzps,
            $sformatf("channel %0d update at sample %0d (epoch %0d) steps the NCO by %0.3f Hz and %0.3f Hz/s",
                      c, record.at, epoch_of_sample(c, record.at), freq, rate));
    end
  endfunction

  // Phase error bounds over a window of epochs
  task automatic check_phase_window(int c, string label, int first, int last);
    real worst = max_abs_phase_deg(c, first, last);
    real rms = rms_phase_deg(c, first, last);
    $display("%s: %s, epochs %0d to %0d: rms phase %0.2f deg, worst %0.2f deg", test_name, label,
             first, last, rms, worst);
    check(worst < AidPhaseLimitDeg, $sformatf("%s: worst phase error %0.2f deg in epochs %0d to %0d",
                                              label, worst, first, last));
  endtask

  // A 515 Hz/s ramp under a 3-state PLL at BN = 18 Hz, aiding from the source switched on 39
  // samples after a dump (inside that update's 80 samples, so it is dropped) and off in the
  // middle of an epoch (no update in flight is of the other state)
  task automatic test_aid_toggle_515();
    localparam int Settle = 500;
    localparam int Aided = 1000;
    localparam int After = 600;
    int c = 0;
    loop_design_t d = test_plans::test_plan("aid_toggle_515", 0, assist_states, assist_bw);
    trk_los_truth truth;
    lgn_aid_source source;
    longint enable_at, disable_at;
    int records, slips, on_epoch, off_epoch, stale_expected;
    real worst_freq, worst_rate;

    configure(c, SignalGpsCa);
    plant[c].set_cn0(45.0, 1);
    plant[c].traj = new(0.0, 1200.0, 515.0, 0.0);
    truth = new(plant[c].traj, 200.0);
    source = new(truth, c, 0.02, 0.005, PlantSeed + 17);
    source.freq_sigma_hz = 0.2;
    source.rate_sigma_hz_s = 2.0;
    write_track_cfg(c, 0, 1, 0, 20, 0);
    load_design(c, d, next_generation(c, 1));
    start_channel(c, 3000, 1.0, 0, 0);
    run_epochs(c, Settle + 1);
    run_plant();

    enable_at = plant[c].next_first + 39;
    disable_at = plant[c].next_first + longint'(Aided) * longint'(plant[c].samples_per_epoch) + 20000;
    records = schedule_source(plant[c], source, enable_at, disable_at - 100);
    schedule_off(plant[c], disable_at);
    on_epoch = epoch_of_sample(c, enable_at);
    off_epoch = epoch_of_sample(c, disable_at);
    stale_expected = 1;
    run_epochs(c, Aided + After);
    run_plant();

    check_phase_window(c, "before aiding", Settle - 200, on_epoch - 1);
    check_phase_window(c, "around the enable", on_epoch, on_epoch + 50);
    check_phase_window(c, "aided", on_epoch + 51, off_epoch - 1);
    check_phase_window(c, "around the disable", off_epoch, off_epoch + 50);
    check_phase_window(c, "after aiding", off_epoch + 51, phase_trace[c].size() - 1);
    slips = count_slips(c, Settle - 200, phase_trace[c].size() - 1);
    check(slips == 0, $sformatf("%0d half-cycle slips", slips));
    check_continuity(c, Settle - 200, worst_freq, worst_rate);
    check(plant[c].aid_stale_updates == stale_expected,
          $sformatf("%0d updates dropped by aiding state, the rule gives %0d", plant[c].aid_stale_updates,
                    stale_expected));
    check(predicted_stale(c) == plant[c].aid_stale_updates,
          $sformatf("%0d updates dropped, the fold log gives %0d", plant[c].aid_stale_updates,
                    predicted_stale(c)));
    check(plant[c].folds.size() == records + 1, $sformatf("%0d folds for %0d records and an off",
                                                          plant[c].folds.size(), records));
    $display("aid_toggle_515: %0d records, on at epoch %0d, off at epoch %0d, %0d slips, %0d updates dropped, worst update step %0.3f Hz and %0.3f Hz/s",
             records, on_epoch, off_epoch, slips, plant[c].aid_stale_updates, worst_freq, worst_rate);
  endtask

  // Aiding enabled with a pure rate term on a 515 Hz/s ramp. The fold moves the whole rate
  // into the aiding term, and only the rate rebase keeps the loop from seeing it twice.
  task automatic test_aid_rate_only();
    localparam int Settle = 500;
    localparam int Aided = 1000;
    int c = 0;
    loop_design_t d = test_plans::test_plan("aid_rate_only", 0, assist_states, assist_bw);
    trk_los_truth truth;
    lgn_aid_source source;
    longint enable_at;
    int slips, on_epoch;
    real worst_before, worst_after, worst_freq, worst_rate;

    configure(c, SignalGpsCa);
    plant[c].set_cn0(45.0, 1);
    plant[c].traj = new(0.0, 1200.0, 515.0, 0.0);
    truth = new(plant[c].traj, 0.0);
    source = new(truth, c, 0.02, 0.0, PlantSeed + 29);
    write_track_cfg(c, 0, 1, 0, 20, 0);
    load_design(c, d, next_generation(c, 1));
    start_channel(c, 3000, 1.0, 0, 0);
    run_epochs(c, Settle + 1);
    run_plant();

    enable_at = plant[c].next_first + 39;
    void'(schedule_source(plant[c], source, enable_at, enable_at + 1, 1));
    on_epoch = epoch_of_sample(c, enable_at);
    run_epochs(c, Aided);
    run_plant();

    worst_before = max_abs_phase_deg(c, on_epoch - 200, on_epoch - 1);
    worst_after = max_abs_phase_deg(c, on_epoch, on_epoch + 199);
    check_phase_window(c, "before aiding", on_epoch - 200, on_epoch - 1);
    check_phase_window(c, "after the enable", on_epoch, phase_trace[c].size() - 1);
    // Quiet: the fold may cost one dropped update, whose correction is far below the noise
    check(worst_after < worst_before + 5.0, $sformatf("worst phase %0.2f deg after the enable, %0.2f deg before",
                                          worst_after, worst_before));
    slips = count_slips(c, on_epoch - 200, phase_trace[c].size() - 1);
    check(slips == 0, $sformatf("%0d half-cycle slips", slips));
    check_continuity(c, on_epoch - 200, worst_freq, worst_rate);
    check(plant[c].aid_stale_updates == 1 && predicted_stale(c) == 1,
          $sformatf("%0d updates dropped by aiding state, the rule gives 1", plant[c].aid_stale_updates));
    check(plant[c].aid_ra != 0 && plant[c].aid_on, "the plant holds the rate term");
    $display("aid_rate_only: rate term %0.2f Hz/s from epoch %0d, worst phase %0.2f deg before and %0.2f deg after, %0d slips, worst update step %0.3f Hz and %0.3f Hz/s",
             real'(plant[c].aid_ra) / Two58 * SampleRate * SampleRate, on_epoch, worst_before, worst_after, slips,
             worst_freq, worst_rate);
  endtask

  // Boost dynamics (98 m/s^2 and 98 m/s^3 along the line of sight) on an adaptive channel with
  // the source's latency and noise. GAIN_JERK holds 10 m/s^3, so q_a tells which jerk was used.
  // The boost starts once the channel is in Adaptive, and the acceleration builds up within
  // 10 ms.
  task automatic test_aid_boost();
    localparam int Settle = 3000;
    localparam int Epochs = 7000;
    localparam real GainJerk = 10.0;
    localparam real BoostJerk = 98.0;
    localparam real BoostStart = 3.0;
    int c = 0;
    int adaptive_from, slips, records;
    trk_los_truth truth;
    lgn_aid_source source;
    logic [31:0] status, qa_word;
    real qa, qa_model, ratio, rms, worst;

    watchdog_cycles = 8000000;
    adaptive_init();
    gain_write(gain_model_pkg::JerkAddr, 32'(int'(GainJerk * 256.0)));
    // The start offset is taken from the plant's default trajectory of 0 Hz, so the channel
    // starts 1 Hz below the 500 Hz carrier
    adaptive_start(c, SignalGpsCa, 45.0, 1, 1.0 - 500.0, 0, 20);
    plant[c].traj = new(0.0, 500.0, 0.0, 0.0);
    plant[c].traj.add_jerk(BoostStart, 98.0 / L1Wavelength / 0.01);
    plant[c].traj.add_jerk(BoostStart + 0.01, BoostJerk / L1Wavelength);
    truth = new(plant[c].traj, 200.0);
    source = new(truth, c, 0.02, 0.01, PlantSeed + 41);
    source.freq_sigma_hz = 0.2;
    source.rate_sigma_hz_s = 2.0;
    records = schedule_source(plant[c], source, plant[c].start_index + 10 * plant[c].samples_per_epoch + 39,
                              plant[c].start_index + longint'(Epochs + 2) * longint'(plant[c].samples_per_epoch));
    // The loop word steps by the aiding term at the enable, by design
    freq_step_limit = 100.0 + truth.doppler_hz(0.01);
    run_all(1, Epochs);

    adaptive_from = Epochs;
    for (int k = 0; k < mode_sequence[c].size(); k++)
      if (mode_sequence[c][k] == int'(lgn_track_pkg::ChanModeAdaptive) && mode_epoch[c][k] < adaptive_from)
        adaptive_from = mode_epoch[c][k];
    check(adaptive_from < Settle, $sformatf("adaptive from epoch %0d, the boost starts at epoch %0d", adaptive_from, Settle));
    check(!visited(c, lgn_track_pkg::ChanModeFallback) && !visited(c, lgn_track_pkg::ChanModeLost),
          $sformatf("boost channel left adaptive operation: %s", sequence_text(c)));
    rms = rms_phase_deg(c, (Settle + Epochs) / 2, Epochs - 1);
    worst = max_abs_phase_deg(c, (Settle + Epochs) / 2, Epochs - 1);
    check(rms < AidJitterLimitDeg, $sformatf("rms phase %0.2f deg", rms));
    check(worst < AidPhaseLimitDeg, $sformatf("worst phase %0.2f deg", worst));
    slips = count_slips(c, adaptive_from, Epochs - 1);
    check(slips == 0, $sformatf("%0d half-cycle slips", slips));
    check(gain_hold_timeouts == 0, $sformatf("%0d gain sets the model asked for never came", gain_hold_timeouts));
    check(jerks_sent == plant[c].folds.size() && jerks_sent > 0,
          $sformatf("%0d aided jerks sent for %0d records taken", jerks_sent, plant[c].folds.size()));

    // q_a of the last set: the aided jerk squared times T_prev E, for a whole T_prev
    reg_read(gain_chan_addr(c, 20'h04), status);
    reg_read(gain_chan_addr(c, 20'h14), qa_word);
    qa = gain_model_pkg::real_value(qa_word);
    qa_model = gmodel.chan[c].qa_last;
    ratio = qa / (BoostJerk * BoostJerk * plant[c].epoch_seconds());
    check(status[19], $sformatf("no aided jerk held, GAIN_CHAN_STATUS 0x%08x", status));
    check(ratio >= 0.999 && ratio - $floor(ratio + 0.5) < 0.001 && ratio - $floor(ratio + 0.5) > -0.001,
          $sformatf("q_a %0.5f m^2/s^5 is not the aided jerk's (%0.5f T_prev)", qa, ratio));
    check(qa_model > 0.0 && (qa - qa_model) / qa_model < 1.0e-4 && (qa - qa_model) / qa_model > -1.0e-4,
          $sformatf("q_a %0.5f m^2/s^5, gain model %0.5f", qa, qa_model));
    $display("aid_boost: %s; %0d records, adaptive from epoch %0d, final T %0d, rms phase %0.2f deg, worst %0.2f deg, %0d slips; q_a %0.4f m^2/s^5 (model %0.4f, %0.2f x 98^2 E)",
             sequence_text(c), records, adaptive_from, status_t(status_trace[c][$]), rms, worst, slips,
             qa, qa_model, ratio);
    adaptive_report();
  endtask

  // The same switches inside 20 ms intervals of a bit-synchronized loop. Neither falls within
  // 80 samples of an interval's end, so no update is dropped, and a record lands in every
  // interval, so the terms move between the interval before the disable and the disable.
  // Channel 1 is switched on and off again inside one interval, which its last dump never shows.
  task automatic test_aid_toggle_t20();
    localparam int Settle = 500;
    localparam int Aided = 1000;
    localparam int After = 600;
    loop_design_t d = test_plans::test_plan("aid_toggle_t20", 0, assist_states, assist_bw);
    trk_los_truth truth[2];
    lgn_aid_source source[2];
    longint enable_at, disable_at;
    int records, on_epoch, off_epoch;
    int slips[2];
    real worst_freq[2], worst_rate[2];

    for (int c = 0; c < 2; c++) begin
      configure(c, SignalGpsCa);
      plant[c].set_cn0(45.0, 1);
      plant[c].bit_offset = 0;
      plant[c].traj = new(0.0, 1200.0 - 400.0 * c, 515.0, 0.0);
      truth[c] = new(plant[c].traj, 200.0);
      source[c] = new(truth[c], c, 0.02, 0.005, PlantSeed + 53 + c);
      source[c].freq_sigma_hz = 0.2;
      source[c].rate_sigma_hz_s = 2.0;
      write_track_cfg(c, 0, 1, 1, 20, 0);
      start_channel(c, 3000, 1.0, 0, 0);
      load_design(c, d, int'(generation[c]));
      run_epochs(c, Settle + 1);
    end
    run_plant();

    // Five epochs and a few samples into an interval
    enable_at = plant[0].next_first + 5 * longint'(plant[0].samples_per_epoch) + 123;
    disable_at = enable_at + longint'(Aided) * longint'(plant[0].samples_per_epoch) + 2 * 48000 + 7000;
    records = schedule_source(plant[0], source[0], enable_at, disable_at - 100);
    schedule_off(plant[0], disable_at);
    on_epoch = epoch_of_sample(0, enable_at);
    off_epoch = epoch_of_sample(0, disable_at);
    void'(schedule_source(plant[1], source[1], enable_at, enable_at + 1));
    schedule_off(plant[1], enable_at + 10 * longint'(plant[1].samples_per_epoch));
    for (int c = 0; c < 2; c++) run_epochs(c, Aided + After);
    run_plant();

    for (int c = 0; c < 2; c++) begin
      check(model[c].active.t == 20, $sformatf("channel %0d active T %0d, expected 20", c, model[c].active.t));
      slips[c] = count_slips(c, Settle - 200, phase_trace[c].size() - 1);
      check(slips[c] == 0, $sformatf("channel %0d: %0d half-cycle slips", c, slips[c]));
      check_continuity(c, Settle - 200, worst_freq[c], worst_rate[c]);
      check(plant[c].aid_stale_updates == 0 && predicted_stale(c) == 0,
            $sformatf("channel %0d: %0d updates dropped by aiding state, the rule gives 0", c,
                      plant[c].aid_stale_updates));
    end
    check_phase_window(0, "before aiding", Settle - 200, on_epoch - 1);
    check_phase_window(0, "around the enable", on_epoch, on_epoch + 100);
    check_phase_window(0, "aided", on_epoch + 101, off_epoch - 1);
    check_phase_window(0, "around the disable", off_epoch, off_epoch + 100);
    check_phase_window(0, "after aiding", off_epoch + 101, phase_trace[0].size() - 1);
    check_phase_window(1, "on and off in one interval", Settle - 200, phase_trace[1].size() - 1);
    check(plant[1].folds.size() == 2 && !plant[1].aid_on, "channel 1 switched on and off");
    $display("aid_toggle_t20: %0d records, on at epoch %0d, off at epoch %0d, %0d and %0d slips, worst update step %0.3f Hz and %0.3f Hz/s, channel 1 %0.3f Hz and %0.3f Hz/s",
             records, on_epoch, off_epoch, slips[0], slips[1], worst_freq[0], worst_rate[0],
             worst_freq[1], worst_rate[1]);
  endtask

  // Switches while the loop is open. No update is sent, so the estimator must follow the NCO's
  // fold of the frequency and the rate on its own. Channel 0 is switched on, channel 1 on and
  // off again, and both then take a closed-loop set, whose first updates show the estimator's
  // state exactly.
  task automatic test_aid_open_loop();
    localparam int Open = 200;
    localparam int Closed = 600;
    loop_design_t d = test_plans::test_plan("aid_open_loop", 0, assist_states, assist_bw);
    trk_los_truth truth[2];
    lgn_aid_source source[2];
    int slips[2];
    int records;

    for (int c = 0; c < 2; c++) begin
      configure(c, SignalGpsCa);
      plant[c].set_cn0(45.0, 1);
      plant[c].traj = new(0.0, 1200.0 - 400.0 * c, 515.0, 0.0);
      truth[c] = new(plant[c].traj, 200.0);
      source[c] = new(truth[c], c, 0.02, 0.0, PlantSeed + 61 + c);
      write_track_cfg(c, 0, 1, 0, 20, 0);
      start_channel(c, 3000 + 13 * c, 0.0, 0, 0);
      run_epochs(c, 51);
    end
    run_plant();

    // One record each in the middle of an epoch, and the disable of channel 1 fifty epochs on
    for (int c = 0; c < 2; c++) begin
      longint at = plant[c].next_first + 20000;
      records = schedule_source(plant[c], source[c], at, at + 1);
      if (c == 1) schedule_off(plant[c], at + 50 * longint'(plant[c].samples_per_epoch));
      run_epochs(c, Open);
    end
    run_plant();

    for (int c = 0; c < 2; c++) begin
      settle(c);
      load_design(c, d, int'(generation[c]));
      run_epochs(c, Closed);
    end
    run_plant();

    for (int c = 0; c < 2; c++) begin
      int last = phase_trace[c].size() - 1;
      check(plant[c].aid_on == (c == 0), $sformatf("channel %0d aiding state %0d at the end", c, plant[c].aid_on));
      check(plant[c].folds.size() == c + 1, $sformatf("channel %0d: %0d folds", c, plant[c].folds.size()));
      check(plant[c].applied_updates > Closed - 10, $sformatf("channel %0d: %0d updates applied", c,
                                                             plant[c].applied_updates));
      check_phase_window(c, $sformatf("channel %0d closed", c), last - 300, last);
      slips[c] = count_slips(c, last - 300, last);
      check(slips[c] == 0, $sformatf("channel %0d: %0d half-cycle slips", c, slips[c]));
    end
    $display("aid_open_loop: %0d and %0d updates applied, %0d and %0d slips over the last 300 epochs",
             plant[0].applied_updates, plant[1].applied_updates, slips[0], slips[1]);
  endtask
