// 180-degree false lock of a strong data channel, included in the module

  localparam logic [RegAddrW-1:0] PldCfgAddr = RegionLock + 20'h10;
  localparam logic [RegAddrW-1:0] PullInTimeAddr = RegionLock + 20'h2C;
  localparam logic [RegAddrW-1:0] StartHoldAddr = RegionLock + 20'h3C;
  localparam logic [RegAddrW-1:0] SettleScaleAddr = RegionLock + 20'h44;
  localparam logic [RegAddrW-1:0] AssistTestAddr = gain_model_pkg::CtrlAddr + 20'h38;
  localparam logic [31:0] AssistTestReset = 32'h5010_2026;

  // 29 dB of S/N per 1 ms epoch
  localparam real StepCn0 = 59.0;
  localparam real StepBound = 5.0;

  // C/N0 tolerances. In steady tracking we hold the meter to the 1 dB of the C/N0 target.
  // Under the false lock the meter's noise term takes in the carrier error (about 0.4 of the
  // prompt power at 1/(2T) with T = 1 ms), so an exact meter reads about 27 to 34 dB-Hz there.
  // The floor is the bottom of the range of the 1 dB target.
  localparam real StepCn0Tolerance = 1.0;
  localparam real StepCn0Floor = 25.0;

  int step_lines = 0;
  int step_misses = 0;

  function automatic void step_outcome(int t, string what, bit ok, string detail);
    step_lines++;
    checks++;
    $display("false_lock_step T %0d ms, %s: %s, %s", t, what, ok ? "met" : "NOT MET", detail);
    if (!ok) begin
      errors++;
      step_misses++;
    end
  endfunction

  function automatic bit set_has_loop(lgn_track_pkg::gain_result_t r);
    bit gains = r.set.gc.mant != 0 || r.set.gf.mant != 0 || r.set.gr.mant != 0
                || r.set.hf.mant != 0 || r.set.hr.mant != 0;
    bit states = (r.set.mode == lgn_track_pkg::ModePll) ? r.set.pll_states != 0 : r.set.fll_states != 0;
    return r.set.enable && states && gains && r.bn != 0;
  endfunction

  function automatic string set_text(lgn_track_pkg::gain_result_t r);
    return $sformatf("%s T %0d %s PLL %0d FLL %0d BN %0.2f Hz", mode_name(int'(r.mode)), r.set.t,
                     (r.set.mode == lgn_track_pkg::ModePll) ? "PLL" : "FLL", r.set.pll_states,
                     r.set.fll_states, real'(r.bn) / 256.0);
  endfunction

  // Runs channel 0 in steps until the last lock status word is Adaptive at T = t, or the limit
  task automatic run_until_adaptive(int t, int limit, int step);
    int done = 0;
    while (done < limit && !(status_trace[0].size() > 0 && status_mode(status_trace[0][$]) == 3
                             && (t == 0 || status_t(status_trace[0][$]) == t))) begin
      run_all(1, step);
      done += step;
    end
  endtask

  // One adaptive GPS C/A channel (data, Pb = 20) at 59 dB-Hz. At T = 1 the bits never change,
  // so no bit sync is declared and the gain unit keeps one epoch. At T = 4 and 20 the data
  // carries bits, so that bit sync is declared, and every coefficient row asks for that T.
  // There the cap sa of the assist test is 0, because an adaptive set above one epoch would
  // otherwise carry its own assist, which pulls the step through before any false lock.
  // In Adaptive at T the carrier steps by 1/(2T) at an interval edge with its phase a quarter
  // cycle back, so the interval after the step has no mean phase error. +FALSE_LOCK_REG writes
  // FALSE_LOCK, where a longer filter shift delays the flag. +STEP_AFTER puts the step that many
  // ms after the channel entered Adaptive at T (at the next bit edge), and +NO_FAST_START keeps
  // the mode registers at their reset values throughout. +PILOT_L5 runs an L5 pilot instead,
  // whose secondary sync the lock unit finds, with every coefficient row asking for T.
  task automatic test_false_lock_step();
    int t = 1;
    int step_epoch, end_epoch;
    real truth = StepCn0;
    real cn0, cn0_low = 1.0e9, cn0_high = -1.0e9;
    bit valid;
    int invalid_reads = 0;
    logic [31:0] word;
    logic [31:0] ahead;
    real t0;
    real bound_hz;
    int seed = 0;
    int step_after = -1;
    bit fast_start = !$test$plusargs("NO_FAST_START");
    bit pilot = $test$plusargs("PILOT_L5");
    logic [31:0] false_lock_word = FalseLockDefault;
    void'($value$plusargs("FALSE_LOCK_T=%d", t));
    void'($value$plusargs("FALSE_LOCK_REG=%h", false_lock_word));
    void'($value$plusargs("STEP_CN0=%f", truth));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("STEP_AFTER=%d", step_after));
    bound_hz = 250.0 / real'(t);

    adaptive_init();
    gain_write(gain_model_pkg::CtrlAddr, GainCtrlReset | 32'h1);
    reg_write(Cn0CfgAddr, 32'h0000_000A);
    if (fast_start) begin
      reg_write(SettleScaleAddr, 32'h0);
      reg_write(PullInTimeAddr, 32'd10);
      reg_write(StartHoldAddr, 32'd5);
      reg_write(PldCfgAddr, 32'h0206);
    end
    if (false_lock_word != FalseLockDefault) reg_write(FalseLockAddr, false_lock_word);
    if (t > 1 || pilot) begin
      gain_write(AssistTestAddr, AssistTestReset & ~32'h0000_FF00);
      for (int r = 0; r < gain_model_pkg::NumRows; r++) begin
        gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32), gain_model_pkg::real_word((real'(t) + 0.5) * 1.0e-3));
        gain_write(gain_model_pkg::CoefAddr + RegAddrW'(r * 32 + 4), 0);
      end
    end
    if (pilot) adaptive_start(0, SignalL5, truth, 1, 1.0, 1, 1, 7);
    else adaptive_start(0, SignalGpsCa, truth, 1, 1.0, 0, 20);
    if (seed != 0) plant[0].rng = new(longint'(seed) * 64'd1000003);
    plant[0].fixed_bits = (t == 1);
    plant[0].bit_offset = 0;

    // Adaptive, then the fast-start registers back at reset
    run_until_adaptive(0, 6000, (step_after >= 0) ? 5 : 50);
    $display("false_lock_step T %0d ms: %s", t, sequence_text(0));
    if (fast_start) begin
      reg_write(SettleScaleAddr, 32'h0420_1010);
      reg_write(PullInTimeAddr, 32'd75);
      reg_write(StartHoldAddr, 32'd75);
      reg_write(PldCfgAddr, 32'h1006);
    end

    // Adaptive at the T of the case, a second for the meter or the given time, then an
    // interval edge
    if (step_after >= 0) begin
      int entered;
      run_until_adaptive(t, 6000, 5);
      entered = mode_epoch[0][$];
      if (entered + step_after > status_trace[0].size()) run_all(1, entered + step_after - status_trace[0].size());
      $display("false_lock_step T %0d ms: Adaptive from epoch %0d, step asked %0d ms after it", t, entered, step_after);
    end else begin
      run_until_adaptive(t, 6000, 100);
      run_all(1, 1000);
    end
    while (!plant[0].is_bit_edge(plant[0].next_epoch)) run_all(1, 1);
    step_epoch = status_trace[0].size();
    ahead = status_trace[0][step_epoch - 1];
    read_lock_state(0, cn0, valid, word);
    step_outcome(t, "Adaptive at T before the step", status_mode(ahead) == 3 && status_t(ahead) == t && ahead[1],
                 $sformatf("mode %s, T %0d, phase lock %0d at epoch %0d", mode_name(status_mode(ahead)), status_t(ahead),
                           ahead[1], step_epoch - 1));
    // The C/N0 target holds from 1 s after the start, so an earlier step has no figure to meet
    if (step_epoch < 1000)
      $display("false_lock_step T %0d ms, C/N0 before the step: not checked, the step comes %0d ms after the start (%0.2f dB-Hz, %s)",
               t, step_epoch, cn0, valid ? "valid" : "not valid");
    else step_outcome(t, "C/N0 before the step", valid && cn0 >= truth - StepCn0Tolerance && cn0 <= truth + StepCn0Tolerance,
                 $sformatf("%0.2f dB-Hz (%s), truth %0.1f dB-Hz, tolerance %0.1f dB", cn0, valid ? "valid" : "NOT VALID",
                           truth, StepCn0Tolerance));

    // Step, with the false-lock event cleared ahead of it
    reg_write(lock_addr(0, LockEventsOffset), 32'h4);
    t0 = plant[0].sample_time(plant[0].next_first);
    plant[0].traj.add_step(t0, 500.0 / real'(t));
    plant[0].traj.seg_phase[plant[0].traj.seg_phase.size() - 1] -= 0.25;

    // The bound, with LOCK_STATE read every 50 ms
    for (int part = 0; part < $rtoi(StepBound * 1000.0) / 50; part++) begin
      logic [31:0] bn_word;
      int k;
      run_all(1, 50);
      read_lock_state(0, cn0, valid, word);
      reg_read(gain_chan_addr(0, 20'h08), bn_word);
      if (!valid) invalid_reads++;
      if (cn0 < cn0_low) cn0_low = cn0;
      if (cn0 > cn0_high) cn0_high = cn0;
      k = status_trace[0].size() - 1;
      if (part % 5 == 4)
        $display("false_lock_step T %0d ms: %4d ms after the step: %s T %0d, lock %0d, false lock %0d, C/N0 %0.2f dB-Hz (%s), df %0.2f Hz, GAIN_CHAN_BN 0x%08x",
                 t, k + 1 - step_epoch, mode_name(status_mode(status_trace[0][k])), status_t(status_trace[0][k]),
                 status_trace[0][k][1], status_trace[0][k][2], cn0, valid ? "valid" : "not valid", freq_trace[0][k],
                 bn_word);
    end
    end_epoch = step_epoch + $rtoi(StepBound * 1000.0);

    // False lock, correction and claim
    begin
      int flagged = 0;
      int settled = -1;
      logic [31:0] last = status_trace[0][end_epoch - 1];
      real df = mean_abs_freq(0, end_epoch - 100, end_epoch - 1);
      for (int k = step_epoch; k < end_epoch; k++) if (status_trace[0][k][2]) flagged++;
      for (int k = end_epoch - 1; k >= step_epoch; k--) begin
        real e = (freq_trace[0][k] < 0.0) ? -freq_trace[0][k] : freq_trace[0][k];
        if (e >= bound_hz) break;
        settled = k;
      end
      $display("false_lock_step T %0d ms: %s; step of %0.2f Hz at epoch %0d", t, sequence_text(0), 500.0 / real'(t), step_epoch);
      step_outcome(t, "false lock flagged", flagged > 0,
                   $sformatf("%0d epochs with false lock in the lock status word, first %0d ms after the step", flagged,
                             (flagged > 0) ? first_flag_after(0, 2, step_epoch) - step_epoch : -1));
      step_outcome(t, "corrected within 5.0 s", status_mode(last) == 3 && df < bound_hz,
                   $sformatf("mode %s, T %0d, mean |df| %0.2f Hz over the last 100 ms of the bound (limit %0.2f Hz), within the limit from %s",
                             mode_name(status_mode(last)), status_t(last), df, bound_hz,
                             (settled < 0) ? "never" : $sformatf("%0d ms after the step", settled - step_epoch)));
      step_outcome(t, "phase lock claimed again", last[1] && !last[2],
                   $sformatf("phase lock %0d, false lock %0d at the end of the bound", last[1], last[2]));
    end

    // Steps of the lock unit against the model's, and the sticky event. At T = 1 the false
    // lock must end in a step, while at 4 and 20 ms the assist of the set can pull it in first.
    begin
      logic [31:0] events;
      int model_steps = (lockstep[0] != null) ? lockstep[0].m.steps_asked : -1;
      bit event_due = model_steps > 0 || first_flag_after(0, 2, step_epoch) >= 0;
      string no_model = "";
      if (model_steps < 0) no_model = " (no model channel)";
      reg_read(lock_addr(0, LockEventsOffset), events);
      step_outcome(t, "false-lock steps as the model's", model_steps >= 0 && fl_steps_seen[0] == model_steps
                   && (t != 1 || model_steps > 0) && events[2] == event_due,
                   $sformatf("%0d steps of the lock unit, %0d of the model%s, LOCK_EVENTS[2] %0d (expected %0d)", fl_steps_seen[0],
                             model_steps, no_model, events[2], event_due));
    end

    // Never Fallback with no loop and a C/N0 of 0
    begin
      int stuck = 0, first_stuck = -1;
      int s = -1;
      for (int k = 0; k < end_epoch; k++) begin
        while (s + 1 < set_trace[0].size() && set_epoch[0][s + 1] <= k) s++;
        if (status_mode(status_trace[0][k]) == 4 && status_trace[0][k][31:24] == 0
            && (s < 0 || !set_has_loop(set_trace[0][s]))) begin
          if (first_stuck < 0) first_stuck = k;
          stuck++;
        end
      end
      step_outcome(t, "never Fallback without a loop at a C/N0 of 0", stuck == 0,
                   $sformatf("%0d epochs, first at epoch %0d", stuck, first_stuck));
    end

    // The set in force at the step and every later one run a loop
    begin
      int total = 0, empty = 0, flagged_sets = 0, assisted = 0;
      int from = 0;
      string first_empty = "";
      foreach (set_trace[0][k]) if (set_epoch[0][k] <= step_epoch) from = k;
      foreach (set_trace[0][k]) begin
        lgn_track_pkg::gain_result_t r = set_trace[0][k];
        int e = set_epoch[0][k];
        if (k < from || e >= end_epoch) continue;
        total++;
        if (!set_has_loop(r)) begin
          if (empty == 0) first_empty = $sformatf(", first %0d ms after the step: %s", e - step_epoch, set_text(r));
          empty++;
        end
        if (e > 0 && status_trace[0][e - 1][2]) begin
          flagged_sets++;
          if (r.set.fll_states != 0) assisted++;
        end
      end
      step_outcome(t, "a loop in every set", total > 0 && empty == 0,
                   $sformatf("%0d of %0d sets from the one in force at the step without a loop%s; %0d sets under false lock, %0d with FLL states",
                             empty, total, first_empty, flagged_sets, assisted));
    end

    // C/N0 under the false lock, and once the meter holds only epochs after the correction
    step_outcome(t, "C/N0 after the step", invalid_reads == 0 && cn0_low >= StepCn0Floor && cn0_high <= truth + StepCn0Tolerance,
                 $sformatf("%0d of %0d reads not valid, %0.2f to %0.2f dB-Hz, truth %0.1f dB-Hz, floor %0.1f dB-Hz",
                           invalid_reads, $rtoi(StepBound * 1000.0) / 50, cn0_low, cn0_high, truth, StepCn0Floor));
    run_all(1, 1100);
    read_lock_state(0, cn0, valid, word);
    step_outcome(t, "C/N0 6.1 s after the step", valid && cn0 >= truth - StepCn0Tolerance && cn0 <= truth + StepCn0Tolerance,
                 $sformatf("%0.2f dB-Hz (%s), truth %0.1f dB-Hz, tolerance %0.1f dB", cn0, valid ? "valid" : "NOT VALID",
                           truth, StepCn0Tolerance));
    adaptive_report();
    $display("false_lock_step T %0d ms: %0d of %0d outcomes not met", t, step_misses, step_lines);
  endtask

  function automatic int first_flag_after(int c, int bit_index, int from);
    for (int k = from; k < status_trace[c].size(); k++) if (status_trace[c][k][bit_index]) return k;
    return -1;
  endfunction

  task automatic run_false_lock_step_test(string name, output bit known);
    known = (name == "false_lock_step");
    if (!known) return;
    watchdog_cycles = 6_000_000;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    test_false_lock_step();
  endtask
