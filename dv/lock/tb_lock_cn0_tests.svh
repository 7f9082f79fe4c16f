// C/N0 acceptance tests of tb_lock, included in the module

  localparam int Cn0Kinds = 5;
  localparam int Cn0Levels = 5;
  localparam real Cn0Tolerance = 1.0;

  // After a step the sums hold only new epochs once 2^A ms (the default CN0_CFG) have
  // passed, and the allowance covers the spread of a fresh estimate just after that
  localparam real Cn0WindowMs = 1024.0;
  localparam real Cn0StepMarginMs = 100.0;

  real cn0_levels[Cn0Levels] = '{25.0, 30.0, 35.0, 40.0, 45.0};
  kind_e cn0_kinds[Cn0Kinds] = '{KindGps, KindE1Data, KindE1Pilot, KindL5Pilot, KindL5Data};

  // Residual phase error of each channel's loop and the estimate after every millisecond
  real jitter_phase[N];
  real jitter_sigma[N];
  real cn0_trace[N][$];

  // Two-component channels are started with both components unless +ONE_COMPONENT
  bit both_components = 1'b1;

  function automatic string kind_name(kind_e kind);
    case (kind)
      KindGps: return "GPS C/A";
      KindE1Data: return "E1-B";
      KindE1Pilot: return "E1-C";
      KindL5Pilot: return "L5 pilot";
      default: return "L5 data";
    endcase
  endfunction

  // Thermal jitter of a 5 Hz PLL on the channel's epochs, from the rule-of-thumb formula
  function automatic real loop_jitter(int chan);
    real cn0, t;
    cn0 = 10.0 ** (model[chan].cn0 / 10.0);
    t = 1.0e-3 * (2.0 ** model[chan].e);
    return $sqrt(5.0 / cn0 * (1.0 + 1.0 / (2.0 * t * cn0)));
  endfunction

  // The symbols of a data component with a secondary code start with the code
  function automatic void align_symbols(int chan);
    if (model[chan].kind == KindL5Data) model[chan].bit_phase = (model[chan].sec_len - model[chan].true_offset % model[chan].sec_len) % model[chan].sec_len;
  endfunction

  // Starts a channel as it meets its signal in adaptive operation: unknown bit phase, the
  // bank's secondary index at 0 while the true offset is random, phase error of a loop
  task automatic operation_start(int chan, kind_e kind, real cn0, int gen);
    setup(chan, kind, cn0, gen);
    if (model[chan].sec_len >= 2) model[chan].true_offset = $urandom_range(0, model[chan].sec_len - 1);
    align_symbols(chan);
    jitter_sigma[chan] = loop_jitter(chan);
    jitter_phase[chan] = jitter_sigma[chan] * gauss();
    if (!both_components) model[chan].other_on = 1'b0;
    cn0_trace[chan].delete();
    start(chan, gen, 1'b1);
  endtask

  // Runs every active channel with its epochs and intervals, the phase error a first-order
  // process with the correlation time of the loop, and the estimate recorded every millisecond
  task automatic run_operation_ms(int ms);
    for (int t = 0; t < ms; t++) begin
      now_ms++;
      for (int c = 0; c < N; c++) begin
        if (model[c].active && ((now_ms % (1 << model[c].e)) == 0)) begin
          epoch_obs_t e;
          real ph, a, t_epoch;
          t_epoch = 1.0e-3 * (2.0 ** model[c].e);
          a = $exp(-4.0 * 5.0 * t_epoch);
          jitter_sigma[c] = loop_jitter(c);
          jitter_phase[c] = a * jitter_phase[c] + $sqrt(1.0 - a * a) * jitter_sigma[c] * gauss();
          model[c].phase = jitter_phase[c];
          e = make_epoch(c, ph);
          send(e, 1'b1, make_interval(e, ph, 0.0, model[c].settle));
        end
      end
      for (int c = 0; c < N; c++) if (model[c].active) cn0_trace[c].push_back(cn0_of(c));
    end
  endtask

  task automatic stop_all();
    for (int c = 0; c < N; c++) begin
      if (model[c].active) command(CmdStop, c, model[c].gen);
      model[c].active = 1'b0;
    end
    repeat (40) @(posedge clk);
  endtask

  // C/N0 after one second on every signal kind and level, one channel each
  task automatic test_cn0(bit presync);
    int chan;
    if (presync) reg_write(32'h06020, 32'h001E_03FF);
    chan = 0;
    for (int k = 0; k < Cn0Kinds; k++) begin
      for (int l = 0; l < Cn0Levels; l++) begin
        setup(chan, cn0_kinds[k], cn0_levels[l], 1);
        model[chan].true_offset = $urandom_range(0, 9);
        model[chan].bank_offset = model[chan].true_offset;
        align_symbols(chan);
        start(chan, 1, 1'b0);
        chan++;
      end
    end
    run_ms(1000, 1'b0);
    repeat (40) @(posedge clk);
    begin
      int declares[N];
      foreach (declares[c]) declares[c] = 0;
      foreach (sync_seen[i]) if (sync_seen[i].kind == SyncSecDeclare) declares[sync_seen[i].chan]++;
      for (int c = 0; c < chan; c++)
        check(declares[c] == int'(flags[c].sec_sync), $sformatf("one declaration event per synchronized channel (%0d)", c));
    end
    for (int c = 0; c < chan; c++) begin
      real err;
      err = cn0_of(c) - model[c].cn0;
      $display("cn0 chan %0d %s truth %.1f estimate %.2f error %.2f sec_sync %0d", c, kind_name(model[c].kind),
               model[c].cn0, cn0_of(c), err, flags[c].sec_sync);
      check(err <= Cn0Tolerance && err >= -Cn0Tolerance,
            $sformatf("C/N0 of channel %0d (%s, %.0f dB-Hz) off by %.2f dB", c, kind_name(model[c].kind), model[c].cn0, err));
      if (model[c].sec_len >= 2)
        check(flags[c].sec_sync == !presync, $sformatf("secondary sync state of channel %0d", c));
    end
  endtask

  // Spread of the estimate after 1 s over independent channels of every kind and level, in
  // operation with the registers at reset. Each cell fills the channels of one round.
  task automatic test_cn0_stats();
    int per_cell = N;
    int need;
    int failed_cells = 0;
    void'($value$plusargs("CHANNELS=%d", per_cell));
    if (per_cell > N) per_cell = N;
    need = (95 * per_cell + 99) / 100;
    for (int k = 0; k < Cn0Kinds; k++) begin
      for (int l = 0; l < Cn0Levels; l++) begin
        real sum = 0.0, sum2 = 0.0, worst = 0.0;
        int hits = 0, synced = 0;
        int gen = 1 + (k * Cn0Levels + l) % 3;
        for (int c = 0; c < per_cell; c++) operation_start(c, cn0_kinds[k], cn0_levels[l], gen);
        run_operation_ms(1000);
        repeat (40) @(posedge clk);
        for (int c = 0; c < per_cell; c++) begin
          real err;
          err = cn0_of(c) - model[c].cn0;
          sum += err;
          sum2 += err * err;
          if (err > worst || -err > worst) worst = (err > 0.0) ? err : -err;
          if (err <= Cn0Tolerance && err >= -Cn0Tolerance) hits++;
          if (flags[c].sec_sync || flags[c].bit_sync) synced++;
        end
        $display("cn0 stats %s at %.0f dB-Hz: %0d of %0d within 1 dB (%.1f%%), mean %.3f dB, rms %.3f dB, worst %.3f dB, %0d synchronized",
                 kind_name(cn0_kinds[k]), cn0_levels[l], hits, per_cell, 100.0 * real'(hits) / real'(per_cell),
                 sum / real'(per_cell), $sqrt(sum2 / real'(per_cell)), worst, synced);
        if (hits < need) failed_cells++;
        check(hits >= need, $sformatf("at least 95%% within 1 dB, %s at %.0f dB-Hz (%0d of %0d)",
                                      kind_name(cn0_kinds[k]), cn0_levels[l], hits, per_cell));
        stop_all();
      end
    end
    $display("cn0 stats: %0d of %0d cells below 95%% within 1 dB", failed_cells, Cn0Kinds * Cn0Levels);
  endtask

  // Time after a step until the estimate enters 1 dB of the new level and stays there
  function automatic int settle_ms(int chan, int from, int to, real truth);
    int last_out = from - 1;
    for (int t = from; t < to && t < cn0_trace[chan].size(); t++) begin
      real err = cn0_trace[chan][t] - truth;
      if (err > Cn0Tolerance || err < -Cn0Tolerance) last_out = t;
    end
    return last_out + 1 - from;
  endfunction

  // A step of 10 dB down and back up, after the first seconds, on eight channels of each kind
  task automatic test_cn0_step();
    localparam int PerKind = 8;
    localparam int HighMs = 3000;
    localparam int LowMs = 3000;
    localparam real High = 40.0;
    localparam real Low = 30.0;
    int worst_down = 0, worst_up = 0;
    real bound_down, bound_up;
    bound_down = Cn0WindowMs + Cn0StepMarginMs;
    bound_up = Cn0WindowMs + Cn0StepMarginMs;
    for (int k = 0; k < Cn0Kinds; k++)
      for (int i = 0; i < PerKind; i++) operation_start(k * PerKind + i, cn0_kinds[k], High, 1);
    run_operation_ms(HighMs);
    for (int c = 0; c < Cn0Kinds * PerKind; c++) model[c].cn0 = Low;
    run_operation_ms(LowMs);
    for (int c = 0; c < Cn0Kinds * PerKind; c++) model[c].cn0 = High;
    run_operation_ms(HighMs);
    for (int k = 0; k < Cn0Kinds; k++) begin
      int down = 0, up = 0;
      for (int i = 0; i < PerKind; i++) begin
        int c = k * PerKind + i;
        int d = settle_ms(c, HighMs, HighMs + LowMs, Low);
        int u = settle_ms(c, HighMs + LowMs, 2 * HighMs + LowMs, High);
        if (d > down) down = d;
        if (u > up) up = u;
      end
      $display("cn0 step %s: %.0f to %.0f dB-Hz within 1 dB after %0d ms, back to %.0f dB-Hz after %0d ms (slowest of %0d channels)",
               kind_name(cn0_kinds[k]), High, Low, down, High, up, PerKind);
      check(real'(down) <= bound_down, $sformatf("%s follows the step down within %.0f ms (%0d ms)", kind_name(cn0_kinds[k]),
                                                 bound_down, down));
      check(real'(up) <= bound_up, $sformatf("%s follows the step up within %.0f ms (%0d ms)", kind_name(cn0_kinds[k]),
                                             bound_up, up));
      if (down > worst_down) worst_down = down;
      if (up > worst_up) worst_up = up;
    end
    $display("cn0 step: slowest response %0d ms down and %0d ms up, bound %.0f ms", worst_down, worst_up, bound_down);
  endtask

  // Which components the meter takes. The other component of channels 0, 1, 2
  // and 3 carries no signal, so a meter that takes it reads the mean of the
  // two signal powers, 10 log10(2) below the truth. Channel 0 uses both by
  // default, ONE selects the tracked component alone on channels 1 and 4, and
  // channels 2 and 3 are started with one component and their other taps fed.
  task automatic test_cn0_components();
    localparam real Level = 40.0;
    real expected[6];
    int rdata;
    setup(0, KindL5Pilot, Level, 1);
    model[0].other_dark = 1'b1;
    expected[0] = Level - 10.0 * $log10(2.0);
    setup(1, KindL5Pilot, Level, 1);
    model[1].other_dark = 1'b1;
    model[1].one = 1'b1;
    expected[1] = Level;
    setup(2, KindL5Pilot, Level, 1);
    model[2].other_on = 1'b0;
    model[2].other_taps = 1'b1;
    model[2].other_dark = 1'b1;
    expected[2] = Level;
    setup(3, KindGps, Level, 1);
    model[3].other_taps = 1'b1;
    model[3].other_dark = 1'b1;
    expected[3] = Level;
    setup(4, KindE1Pilot, Level, 1);
    model[4].one = 1'b1;
    expected[4] = Level;
    setup(5, KindE1Data, Level, 1);
    expected[5] = Level;
    for (int c = 0; c < 6; c++) begin
      if (model[c].sec_len >= 2) model[c].true_offset = $urandom_range(0, model[c].sec_len - 1);
      model[c].bank_offset = model[c].true_offset;
      align_symbols(c);
      start(c, 1, 1'b0);
    end
    reg_read(32'h30100, rdata);
    check(rdata == 32'h10, $sformatf("LOCK_CFG of channel 1 reads ONE: 0x%08x", rdata));
    reg_read(32'h30000, rdata);
    check(rdata == 32'h0, $sformatf("LOCK_CFG of channel 0 reads its reset value: 0x%08x", rdata));
    run_ms(1000, 1'b0);
    repeat (40) @(posedge clk);
    for (int c = 0; c < 6; c++) begin
      real err;
      err = cn0_of(c) - expected[c];
      $display("cn0 components chan %0d %s truth %.1f expected %.2f estimate %.2f", c, kind_name(model[c].kind),
               model[c].cn0, expected[c], cn0_of(c));
      check(err <= Cn0Tolerance && err >= -Cn0Tolerance,
            $sformatf("C/N0 of channel %0d (%s) %.2f, expected %.2f", c, kind_name(model[c].kind), cn0_of(c), expected[c]));
    end
  endtask

  // Dispatch of the tests above, with the seed set of the row
  task automatic run_cn0_test(string test, output bit known);
    int seed;
    if ($value$plusargs("SEED=%d", seed)) process::self().srandom(seed);
    if ($test$plusargs("ONE_COMPONENT")) both_components = 1'b0;
    known = 1'b1;
    case (test)
      "cn0": test_cn0(1'b0);
      "cn0_presync": test_cn0(1'b1);
      "cn0_stats": test_cn0_stats();
      "cn0_step": test_cn0_step();
      "cn0_components": test_cn0_components();
      default: known = 1'b0;
    endcase
  endtask
