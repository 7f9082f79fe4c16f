  // Hold test and entry search against the tracking reference model. An outcome passes
  // when it is the model's at the nominal limit, or at the limit and floors moved by
  // 2^-10 either way, which the unit's accuracy allows near a boundary.
  localparam real HoldSlack = 2.0 ** -10;

  hold_result_t holds[$];
  int hold_cycles_max = 0;
  string hold_cycles_at = "";
  gain_ref_pkg::ref_setup_t hold_worst;
  chan_mode_e hold_worst_mode;

  always @(posedge clk) begin
    if (rst_n && hold_valid) holds.push_back(hold_out);
  end

  function automatic bit entry_matches(gain_ref_pkg::ref_entry_t want, bit found, int t, real bn);
    if (want.valid != found) return 0;
    if (!found) return 1;
    return t == want.t && gain_model::absr(bn - want.bn) <= want.bn * 2.0 ** -10 + 1.0 / 256.0;
  endfunction

  function automatic string entry_text(gain_ref_pkg::ref_entry_t e);
    return e.valid ? $sformatf("T %0d BN %.3f", e.t, e.bn) : "none";
  endfunction

  // Channel set-up and register writes of one configuration
  task automatic hold_config(int c, gain_ref_pkg::ref_setup_t s);
    gain_model::start_pll = s.order;
    gain_model::osc = s.osc;
    gain_model::chans[c].pilot = s.pilot;
    gain_model::chans[c].one_epoch_data = !s.pilot && s.period < 2;
    write_ctrl();
    reg_write(20'h0500C, 32'($rtoi(s.jerk * 256.0 + 0.5)));
    setup(c, 1, 0, s.epoch_ms, s.band);
    wait_idle();
    results.delete();
    holds.delete();
  endtask

  // One solve in MODE at the setup's C/N0, with the set and hold result it sent
  task automatic hold_solve(int c, gain_ref_pkg::ref_setup_t s, chan_mode_e mode,
                            output gain_result_t r, output bit sent, output bit hold_seen,
                            output bit hold_ok);
    results.delete();
    holds.delete();
    send_status(c, mode, real'(s.cn0_code) / 16.0, s.synced, s.period, 1'b1);
    wait_idle();
    begin
      logic [31:0] busy;
      reg_read(20'h05060, busy);
      if (int'(busy) > hold_cycles_max) begin
        hold_cycles_max = int'(busy);
        hold_cycles_at = $sformatf("mode %0d at %.4f dB-Hz, E %0d ms, P %0d, synced %0b, order %0d, jerk %.1f, osc %0d",
                                   mode, real'(s.cn0_code) / 16.0, s.epoch_ms, s.period, s.synced,
                                   s.order, s.jerk, s.osc);
        hold_worst = s;
        hold_worst_mode = mode;
      end
    end
    take_result(c, r, sent);
    hold_seen = 0;
    hold_ok = 0;
    foreach (holds[i]) begin
      if (int'(holds[i].chan) == c) begin
        check(!hold_seen, "one hold result per solve");
        hold_seen = 1;
        hold_ok = holds[i].ok;
        check(int'(holds[i].gen) == gain_model::chans[c].gen, "hold result generation");
      end
    end
  endtask

  // Entry set of a start-up solve and the hold result of a pull-in solve at one C/N0
  task automatic hold_point(int c, gain_ref_pkg::ref_setup_t s, ref int mismatches,
                            ref int found_count, ref int border);
    gain_ref_pkg::ref_entry_t want, low, high;
    gain_result_t r;
    bit sent, hold_seen, hold_ok, found, ok;
    real bn;
    want = gain_ref_pkg::entry(s, 0.0);
    low = gain_ref_pkg::entry(s, -HoldSlack);
    high = gain_ref_pkg::entry(s, HoldSlack);
    if (low.valid != want.valid || high.valid != want.valid || low.t != want.t || high.t != want.t) begin
      border++;
    end

    hold_solve(c, s, ChanModePllStart, r, sent, hold_seen, hold_ok);
    check(sent, "start-up set sent");
    check(!hold_seen, "no hold result from a start-up solve");
    found = r.set.mode == ModePll;
    bn = real'(r.bn) / 256.0;
    ok = entry_matches(want, found, int'(r.set.t), bn) || entry_matches(low, found, int'(r.set.t), bn) ||
         entry_matches(high, found, int'(r.set.t), bn);
    check(ok, $sformatf("entry search at %.4f dB-Hz, E %0d ms, P %0d, synced %0b, order %0d, jerk %.1f, osc %0d: unit %s, model %s",
                        real'(s.cn0_code) / 16.0, s.epoch_ms, s.period, s.synced, s.order, s.jerk,
                        s.osc, found ? $sformatf("T %0d BN %.3f", r.set.t, bn) : "none",
                        entry_text(want)));
    if (!ok) mismatches++;
    if (found) begin
      found_count++;
      check(int'(r.set.pll_states) == s.order, "entry set PLL states");
    end else begin
      check(r.set.mode == ModeFll && r.set.pll_states == 2'd0, "failed search sends an FLL-only set");
    end

    hold_solve(c, s, ChanModePullIn, r, sent, hold_seen, hold_ok);
    check(sent && hold_seen, "pull-in solve sends a set and a hold result");
    check(hold_ok == want.valid || hold_ok == low.valid || hold_ok == high.valid,
          $sformatf("pull-in hold at %.4f dB-Hz: %0b, model %0b", real'(s.cn0_code) / 16.0,
                    hold_ok, want.valid));
  endtask

  // The longest solve of the sweep, requested by every channel at once
  task automatic hold_budget();
    logic [31:0] busy;
    gain_ref_pkg::ref_setup_t s = hold_worst;
    gain_model::start_pll = s.order;
    gain_model::osc = s.osc;
    write_ctrl();
    reg_write(20'h0500C, 32'($rtoi(s.jerk * 256.0 + 0.5)));
    for (int k = 0; k < NumChannels; k++) begin
      gain_model::chans[k].pilot = s.pilot;
      gain_model::chans[k].one_epoch_data = !s.pilot && s.period < 2;
      setup(k, 2, 0, s.epoch_ms, s.band);
    end
    wait_idle();
    results.delete();
    holds.delete();
    for (int k = 0; k < NumChannels; k++) begin
      @(negedge clk);
      status = '0;
      status.chan = chan_t'(k);
      status.gen = gen_t'(gain_model::chans[k].gen);
      status.mode = hold_worst_mode;
      status.restart = 1'b1;
      status.cn0 = Cn0W'(s.cn0_code);
      status.synced = s.synced;
      status.period = PeriodW'(s.period);
      status.pilot = s.pilot;
      status_valid = 1'b1;
      @(negedge clk);
      status_valid = 1'b0;
      repeat (2) @(negedge clk);
    end
    wait_idle(8000000);
    reg_read(20'h05060, busy);
    check(results.size() == NumChannels, $sformatf("%0d sets from %0d channels", results.size(), NumChannels));
    $display("hold: %0d channels of the longest solve at once in %0d cycles", NumChannels, busy);
    results.delete();
    holds.delete();
  endtask

  task automatic test_hold();
    gain_ref_pkg::ref_setup_t s;
    int mismatches = 0;
    int found_count = 0;
    int border = 0;
    int points = 0;
    int c = 5;
    // Signal kinds: GPS C/A, E1 pilot, L5 pilot and a component without a period
    int kinds[4] = '{0, 1, 2, 0};
    int epochs[4] = '{1, 4, 1, 1};
    int periods[4] = '{20, 25, 20, 1};
    bit pilots[4] = '{0, 1, 1, 0};
    int bands[4] = '{0, 0, 1, 0};
    real jerks[3] = '{0.0, 30.0, 120.0};
    gain_model::entry_fll = 0;
    foreach (kinds[k]) begin
      for (int synced = 0; synced < 2; synced++) begin
        if (periods[k] == 1 && synced == 1) continue;
        for (int order = 2; order <= 3; order++) begin
          foreach (jerks[j]) begin
            for (int osc_row = 0; osc_row < 2; osc_row++) begin
              s = gain_ref_pkg::reset_setup();
              s.kind = kinds[k];
              s.band = bands[k];
              s.epoch_ms = epochs[k];
              s.period = periods[k];
              s.pilot = pilots[k];
              s.synced = synced;
              s.order = order;
              s.jerk = jerks[j];
              s.osc = osc_row;
              hold_config(c, s);
              for (int code = 224; code <= 800; code += 48) begin
                s.cn0_code = code;
                hold_point(c, s, mismatches, found_count, border);
                points++;
              end
            end
          end
        end
      end
    end

    // Directed points across the hold boundary, one code (1/16 dB-Hz) apart
    s = gain_ref_pkg::reset_setup();
    s.synced = 1;
    hold_config(c, s);
    for (int code = 300; code <= 380; code++) begin
      s.cn0_code = code;
      hold_point(c, s, mismatches, found_count, border);
      points++;
    end
    $display("hold: %0d points, %0d entry sets found, %0d near a boundary, %0d mismatches",
             points, found_count, border, mismatches);
    $display("hold: longest solve %0d cycles, %s", hold_cycles_max, hold_cycles_at);
    hold_budget();

    // The longest search the registers allow: no floors and no oscillator terms, so every
    // bandwidth of every interval up to 20 ms is tried at a C/N0 where none passes
    reg_write(20'h05030, 32'h28);
    for (int o = 0; o < 2; o++) begin
      reg_write(20'h05098 + 20'(8 * o), 0);
      reg_write(20'h0509C + 20'(8 * o), 0);
    end
    s = gain_ref_pkg::reset_setup();
    s.period = 1;
    s.cn0_code = 64;
    s.floor2 = 0.0;
    s.floor3 = 0.0;
    s.h0 = '{0.0, 0.0};
    s.hm2 = '{0.0, 0.0};
    hold_config(c, s);
    hold_cycles_max = 0;
    hold_point(c, s, mismatches, found_count, border);
    $display("hold: longest search %0d cycles, %s", hold_cycles_max, hold_cycles_at);
    hold_budget();
    reg_write(20'h05030, 32'h0020_2028);
    reg_write(20'h05098, 32'h00AB_971E);
    reg_write(20'h0509C, 32'h00AF_BCE5);
    reg_write(20'h050A0, 32'h00B1_971E);
    reg_write(20'h050A4, 32'h00A6_CFEF);
    check(found_count > 0 && found_count < points, "the sweep crosses the hold boundary");
    gain_model::start_pll = 3;
    gain_model::osc = 0;
    write_ctrl();
    reg_write(20'h0500C, 32'd0);
  endtask

  // Presence and false lock: a change of either bit triggers a solve, FLL-only sets run no
  // loop and PLL sets keep their forms with zero gains while the signal is absent, and a
  // false lock forces the assist only while fl_assist is set. The hold bit of
  // GAIN_CHAN_STATUS follows the hold results.
  task automatic test_presence();
    logic [31:0] word;
    int c = 6;
    int sets_before;
    setup(c, 3);
    expect_set(c, ChanModePullIn, 0.0, 0, 20);
    send_status(c, ChanModePullIn, 40.0, 1, 20);
    expect_set(c, ChanModePullIn, 40.0, 1, 20);
    reg_read(chan_addr(c, 4), word);
    check(word[21] == 1'b1, "hold bit after a pull-in solve whose search found a set");

    // Only the presence bit changes
    send_status(c, ChanModePullIn, 40.0, 1, 20, 0, 1);
    expect_set(c, ChanModePullIn, 40.0, 1, 20);
    check(last_result.set.fll_states == 2'd0 && last_result.set.settle == '0, "absent pull-in set runs no loop");
    send_status(c, ChanModePllStart, 40.0, 1, 20, 0, 1);
    expect_set(c, ChanModePllStart, 40.0, 1, 20);
    send_status(c, ChanModePllStart, 40.0, 1, 20, 0, 0);
    expect_set(c, ChanModePllStart, 40.0, 1, 20);
    send_status(c, ChanModeAdaptive, 40.0, 1, 20, 0, 1);
    expect_set(c, ChanModeAdaptive, 40.0, 1, 20);
    send_status(c, ChanModeFallback, 30.0, 1, 20, 0, 1);
    expect_set(c, ChanModeFallback, 30.0, 1, 20);

    // At reset a false lock only triggers a solve, and the set keeps its own assist
    send_status(c, ChanModeAdaptive, 40.0, 1, 20, 0, 0, 1, 1);
    expect_set(c, ChanModeAdaptive, 40.0, 1, 20);
    send_status(c, ChanModeReentry, 40.0, 0, 20, 0, 0, 0, 1);
    expect_set(c, ChanModeReentry, 40.0, 0, 20);
    send_status(c, ChanModeReentry, 40.0, 0, 20);
    expect_set(c, ChanModeReentry, 40.0, 0, 20);

    // With fl_assist set only the false-lock bit changes, on adaptive, entry and
    // one-epoch sets
    reg_write(20'h05038, 32'h5011_2026);
    gain_model::fl_assist = 1;
    foreach (gain_model::pullin_table[k]) begin
      real cn0 = 24.0 + 2.0 * real'(k);
      send_status(c, ChanModeAdaptive, cn0, 1, 20, 0, 0, 0);
      expect_set(c, ChanModeAdaptive, cn0, 1, 20);
      send_status(c, ChanModeAdaptive, cn0, 1, 20, 0, 0, 1);
      expect_set(c, ChanModeAdaptive, cn0, 1, 20);
    end
    // On 0.5 ms halves the FLL test leaves no forced assist at 40 dB-Hz, on 10 ms halves
    // it keeps the one-state assist at 12 Hz
    send_status(c, ChanModeReentry, 40.0, 0, 20, 0, 0, 1);
    expect_set(c, ChanModeReentry, 40.0, 0, 20);
    check(last_result.set.fll_states == 2'd0, "no forced assist on a one-epoch entry set");

    // Under strong false lock the test takes the 10 ms fallback half, also where the
    // false-lock flag itself has cleared
    send_status(c, ChanModeReentry, 40.0, 0, 20, 0, 0, 1, 1);
    expect_set(c, ChanModeReentry, 40.0, 0, 20);
    check(last_result.set.fll_states == 2'd1, "forced assist on a one-epoch entry set under strong false lock");
    send_status(c, ChanModeReentry, 40.0, 0, 20, 0, 0, 0, 1);
    expect_set(c, ChanModeReentry, 40.0, 0, 20);
    check(last_result.set.fll_states == 2'd1, "forced assist while only strong false lock is set");
    send_status(c, ChanModeReentry, 40.0, 1, 20, 0, 0, 1);
    expect_set(c, ChanModeReentry, 40.0, 1, 20);
    check(last_result.set.fll_states == 2'd1 && last_result.set.t == 8'd20,
          "forced one-state assist on an entry set of 20 ms");
    send_status(c, ChanModeReentry, 40.0, 1, 20, 0, 0, 0);
    expect_set(c, ChanModeReentry, 40.0, 1, 20);

    // With fl_assist clear a false lock changes nothing but triggers a solve
    reg_write(20'h05038, 32'h5010_2026);
    gain_model::fl_assist = 0;
    send_status(c, ChanModeAdaptive, 40.0, 1, 20, 0, 0, 1);
    expect_set(c, ChanModeAdaptive, 40.0, 1, 20);

    // A status word that repeats the last sends nothing
    sets_before = sent[c];
    send_status(c, ChanModeAdaptive, 40.0, 1, 20, 0, 0, 1);
    wait_idle();
    check(sent[c] == sets_before, "a repeated status word with the same bits sends no set");

    // A fallback solve whose search fails clears the hold bit
    send_status(c, ChanModeFallback, 15.0, 1, 20);
    expect_set(c, ChanModeFallback, 15.0, 1, 20);
    reg_read(chan_addr(c, 4), word);
    check(word[21] == 1'b0, "hold bit after a fallback solve whose search failed");
  endtask
