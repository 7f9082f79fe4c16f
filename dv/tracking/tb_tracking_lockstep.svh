// Lock-step check of adaptive channels, included in tb_tracking

  trk_lockstep_pkg::trk_lockstep lockstep[NumChannels];
  bit lockstep_off = 0;
  bit lockstep_table = 0;

  // One call per channel, right after its start command. Channels of a kind that the
  // model has no parameters for are named in the log and left out.
  function automatic void lockstep_start(int c, signal_kind_e kind, bit pilot);
    int model_kind;
    lockstep[c] = null;
    if (lockstep_off) return;
    if (!lockstep_table) begin
      trk_adaptive_pkg::ad_tables::load_pif("dv/gain/pif_table.csv");
      lockstep_table = 1;
    end
    if (kind == SignalGpsCa && !pilot) model_kind = 0;
    else if (kind == SignalE1 && pilot) model_kind = 1;
    else if (kind == SignalL5 && pilot) model_kind = 2;
    else begin
      $display("lockstep: channel %0d not compared, the model has no %s %s component", c, kind.name(),
               pilot ? "pilot" : "data");
      return;
    end
    lockstep[c] = new(c, model_kind, pilot, int'(generation[c]),
                      trk_probe_pkg::gain_bound && trk_probe_pkg::lock_bound);
    lockstep[c].start(start_cmd[c]);
  endfunction

  function automatic bit lockstep_live(int c, int gen);
    return c < NumChannels && lockstep[c] != null && lockstep[c].gen == gen;
  endfunction

  // The dump that lgn_tracking took, with the lock status word of that cycle
  function automatic void lockstep_dump(epoch_dump_t taken);
    int c = int'(taken.chan);
    if (taken.partial || !lockstep_live(c, int'(taken.gen))) return;
    lockstep[c].take_dump(taken, lock_status[c], cycle);
  endfunction

  function automatic void lockstep_status(lgn_track_pkg::gain_status_t s);
    if (lockstep_live(int'(s.chan), int'(s.gen))) lockstep[int'(s.chan)].take_status(s);
  endfunction

  function automatic void lockstep_result(lgn_track_pkg::gain_result_t r);
    if (lockstep_live(int'(r.chan), int'(r.gen))) lockstep[int'(r.chan)].take_result(r, cycle);
  endfunction

  // An update of the design, taken before the continuity check of the update, which asks for
  // the model's false-lock step of that update in Hz
  function automatic real lockstep_update(nco_update_t u);
    if (!lockstep_live(int'(u.chan), int'(u.gen))) return 0.0;
    lockstep[int'(u.chan)].take_update(u);
    return lockstep[int'(u.chan)].update_step * SampleRate;
  endfunction

  function automatic void lockstep_step(lgn_track_pkg::freq_step_t s);
    if (lockstep_live(int'(s.chan), int'(s.gen))) lockstep[int'(s.chan)].take_step(s);
  endfunction

  always @(posedge clk) begin
    if (rst_n && cmd_valid && lockstep_live(int'(cmd.chan), int'(cmd.gen)))
      lockstep[int'(cmd.chan)].take_command(cmd);
    if (rst_n && reg_req.valid && reg_req.write && reg_rsp.ready) begin
      trk_lockstep_pkg::take_register(reg_req.addr, reg_req.wdata);
      foreach (lockstep[c]) if (lockstep[c] != null) lockstep[c].take_register(reg_req.addr, reg_req.wdata);
    end
  end

  // A line per channel, and a failed check for each channel with a mismatch
  bit lockstep_reported = 0;
  function automatic void lockstep_report();
    int compared = 0;
    int total = 0;
    lockstep_reported = 1;
    if (lockstep_off) begin
      $display("lockstep %s: off", test_name);
      return;
    end
    foreach (lockstep[c]) begin
      if (lockstep[c] == null) continue;
      compared++;
      total += lockstep[c].mismatches();
      $display("%s", lockstep[c].report_line());
      check(lockstep[c].mismatches() == 0,
            $sformatf("channel %0d: %0d lock-step mismatches with the adaptive channel model", c,
                      lockstep[c].mismatches()));
    end
    foreach (trk_lockstep_pkg::unmodelled[k])
      $display("lockstep %s: register %s written, not in the model", test_name, trk_lockstep_pkg::unmodelled[k]);
    $display("lockstep %s: %0d channels compared, %0d mismatches", test_name, compared, total);
  endfunction

  initial lockstep_off = $test$plusargs("NO_LOCKSTEP");

  // A test that stops at an earlier failed check still shows the comparison
  final begin
    if (!lockstep_reported)
      foreach (lockstep[c]) if (lockstep[c] != null) $display("%s", lockstep[c].report_line());
  end
