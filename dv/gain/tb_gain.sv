// lgn_gain alone, every result checked against the gain model
module tb_gain;

  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import gain_model_pkg::*;

  localparam int NumChannels = 64;
  localparam int EpochCycles = 384000;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic status_valid = 1'b0;
  gain_status_t status = '0;
  logic cmd_valid = 1'b0;
  chan_cmd_t cmd = '0;
  logic jerk_valid = 1'b0;
  aid_jerk_t jerk = '0;
  logic result_valid;
  gain_result_t result;
  logic result_ready = 1'b1;
  reg_req_t reg_req = '0;
  reg_rsp_t reg_rsp;
  logic limit_pulse;

  always #1.302ns clk = ~clk;

  lgn_gain #(
      .NumChannels(NumChannels)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .status_valid_i (status_valid),
      .status_i       (status),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .jerk_valid_i   (jerk_valid),
      .jerk_i         (jerk),
      .result_valid_o (result_valid),
      .result_o       (result),
      .result_ready_i (result_ready),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .limit_o        (limit_pulse)
  );

  // Test state
  string test_name = "modes";
  string table_file = "dv/gain/pif_table.csv";
  string set_file = "";
  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  longint watchdog_cycles = 20000000;
  int ready_percent = 100;
  int trace_chan = -1;

  gain_model model;
  gain_expect_t expected[NumChannels][$];
  gen_t generation[NumChannels];
  int old_gen_allowed[NumChannels];
  bit unchecked[NumChannels];
  int unchecked_results[NumChannels];
  longint cmd_cycle[NumChannels];
  longint valid_since = 0;
  int results_seen = 0;
  int results_stale = 0;
  int limit_pulses = 0;
  longint last_result_cycle = 0;
  longint last_status_cycle = -100;
  semaphore status_lock = new(1);
  semaphore reg_lock = new(1);
  semaphore cmd_lock = new(1);

  // Figures of the run
  real worst_gain_error = 0.0;
  real worst_kalman_error = 0.0;
  real worst_bn_error = 0.0;
  int t_seen[int];
  int modes_seen[int];
  int forms_seen[string];

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) $fatal(1, "watchdog: test %s passed %0d cycles", test_name, cycle);
  end

  // Result ready with backpressure
  always @(negedge clk) result_ready <= ($urandom_range(99) < ready_percent);

  // Reset behaviour and the result handshake
  logic held_valid = 1'b0;
  gain_result_t held_result;
  always @(posedge clk) begin
    if (!rst_n) begin
      check(result_valid === 1'b0 && limit_pulse === 1'b0 && reg_rsp === '0,
            "outputs not low in reset");
    end else begin
      if (held_valid) begin
        check(result_valid === 1'b1 && result === held_result,
              "result changed or fell while waiting for ready");
      end
      if (result_valid && !held_valid) valid_since = cycle;
      held_valid <= result_valid && !result_ready;
      held_result <= result;
      if (limit_pulse === 1'b1) limit_pulses++;
      check(!$isunknown(result_valid) && !$isunknown(limit_pulse), "unknown valid or limit");
      if (result_valid && result_ready) take_result(result);
    end
  end

  // Register bus

  // Stimulus changes and handshakes are judged at the falling edge, a little after it,
  // so that neither simulator's ordering of processes at the rising edge matters.
  task automatic reg_access(bit write, logic [RegAddrW-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    int wait_cycles = 0;
    reg_lock.get(1);
    @(negedge clk);
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    #10ps;
    while (!reg_rsp.ready) begin
      @(negedge clk);
      #10ps;
      wait_cycles++;
      if (wait_cycles > RegAnswerCycles) $fatal(1, "register access at 0x%05x not answered in %0d cycles", addr, RegAnswerCycles);
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    @(negedge clk);
    reg_req <= '0;
    reg_lock.put(1);
  endtask

  function automatic logic [RegAddrW-1:0] chan_addr(int c, logic [RegAddrW-1:0] offset);
    return RegionGainChannel + RegAddrW'(c * 256) + offset;
  endfunction

  // Register writes go to the model as well
  task automatic reg_write(logic [RegAddrW-1:0] addr, logic [31:0] wdata);
    logic [31:0] unused;
    bit error;
    reg_access(1'b1, addr, wdata, unused, error);
    check(!error, $sformatf("write to 0x%05x answered with an error", addr));
    mirror_write(addr, wdata);
    if (addr >= RegionGainChannel && (addr & 20'hFF) == ChanCfgOffset) begin
      int c = int'((addr - RegionGainChannel) >> 8);
      if (c < NumChannels && model.chan[c].active) settle(c);
    end
  endtask

  task automatic reg_read(logic [RegAddrW-1:0] addr, output logic [31:0] rdata);
    bit error;
    reg_access(1'b0, addr, '0, rdata, error);
    check(!error, $sformatf("read of 0x%05x answered with an error", addr));
  endtask

  function automatic void mirror_write(logic [RegAddrW-1:0] addr, logic [31:0] wdata);
    int c = model.write_register(addr, wdata);
    if (c >= 0 && trace_chan == c) $display("trace: cycle %0d GAIN_CHAN_CFG 0x%08x", cycle, wdata);
    if (c >= 0 && model.may_trigger(c)) push_expected(c);
  endfunction

  // Expected results

  function automatic void push_expected(int c);
    gain_expect_t e = model.predict(c);
    if (e.send) expected[c].push_back(e);
  endfunction

  function automatic real relative(real got, real want);
    real diff = got - want;
    real mag = (want < 0.0) ? -want : want;
    if (diff < 0.0) diff = -diff;
    if (mag == 0.0) return (diff == 0.0) ? 0.0 : 1.0;
    return diff / mag;
  endfunction

  // A gain within its relative tolerance, or zero where zero is expected. The word's own
  // rounding is half an LSB of a mantissa of at least 2^15.
  function automatic bit gain_close(gain_t got, real want, real tolerance, output real error_value);
    real value = gain_real(got);
    error_value = 0.0;
    real floor_step = 2.0 ** -80;
    if (want == 0.0) return value == 0.0;
    error_value = relative(value, want);
    // Below 2^-64 the exponent is capped at 63, so the mantissa loses bits
    if (want < 2.0 ** -64) return (value - want <= tolerance * want + floor_step) && (want - value <= tolerance * want + floor_step);
    return error_value <= tolerance + 2.0 ** -15;
  endfunction

  function automatic bit result_matches(gain_result_t r, gain_expect_t e, bit report);
    real tolerance = 2.0 ** -10;
    real kalman_tolerance = 4.0 * real_value(model.tol_word) + 2.0 ** -10;
    real bn = real'(r.bn) / 256.0;
    bit ok = 1;
    string why = "";
    if (int'(r.gen) != e.gen) begin ok = 0; why = {why, " gen"}; end
    if (int'(r.mode) != e.mode) begin ok = 0; why = {why, " mode"}; end
    if (int'(r.set.t) != e.t_low && int'(r.set.t) != e.t_high) begin ok = 0; why = {why, $sformatf(" T %0d not %0d/%0d", r.set.t, e.t_low, e.t_high)}; end
    if (int'(r.set.mode) != e.loop_mode) begin ok = 0; why = {why, " loop mode"}; end
    if (int'(r.set.pll_states) != e.pll_states) begin ok = 0; why = {why, $sformatf(" pll states %0d", r.set.pll_states)}; end
    if (int'(r.set.fll_states) != e.fll_states) begin ok = 0; why = {why, $sformatf(" fll states %0d", r.set.fll_states)}; end
    if (r.set.enable !== e.enable) begin ok = 0; why = {why, " enable"}; end
    if (r.set.dp != gain_t'({e.dp[15:0], e.dp[21:16]}) || r.set.di != gain_t'({e.di[15:0], e.di[21:16]})) begin ok = 0; why = {why, " dll words"}; end
    begin
      gain_t got[5] = '{r.set.gc, r.set.gf, r.set.gr, r.set.hf, r.set.hr};
      real want[5] = '{e.gc, e.gf, e.gr, e.hf, e.hr};
      string names[5] = '{"Gc", "Gf", "Gr", "Hf", "Hr"};
      for (int i = 0; i < 5; i++) begin
        bit kalman_gain = e.kalman && i < 3;
        real error_value;
        if (!gain_close(got[i], want[i], kalman_gain ? kalman_tolerance : tolerance, error_value)) begin
          ok = 0;
          why = {why, $sformatf(" %s %g/%g", names[i], gain_real(got[i]), want[i])};
        end
        if (report && kalman_gain && error_value > worst_kalman_error) worst_kalman_error = error_value;
        if (report && !kalman_gain && error_value > worst_gain_error) worst_gain_error = error_value;
      end
    end
    begin
      real bn_error = bn - e.bn;
      if (bn_error < 0.0) bn_error = -bn_error;
      if (report && e.bn > 0.0 && bn_error / e.bn > worst_bn_error) worst_bn_error = bn_error / e.bn;
      if (bn_error > tolerance * e.bn + 1.0 / 256.0) begin ok = 0; why = {why, $sformatf(" bn %f/%f", bn, e.bn)}; end
    end
    begin
      real settle_want = (e.settle > 65535.0) ? 65535.0 : e.settle;
      real settle_error = real'(r.set.settle) - settle_want;
      if (settle_error < 0.0) settle_error = -settle_error;
      if (settle_error > 1.0 + tolerance * settle_want) begin ok = 0; why = {why, $sformatf(" settle %0d/%.1f", r.set.settle, settle_want)}; end
    end
    if (e.limit_sure && r.limit !== e.limit) begin ok = 0; why = {why, $sformatf(" limit %0d/%0d (model %0d iterations)", r.limit, e.limit, e.iterations)}; end
    if (report && !ok)
      $error("channel %0d result differs from the model:%s (cn0 %0.3f dB-Hz, mode %0d, q_a %g level %0d)",
             e.chan, why, e.cn0 / 16.0, e.mode, e.qa, e.level);
    return ok;
  endfunction

  // Every result is compared with the oldest expected one of its channel. Where the T or the
  // level is allowed two values, the neighbour is tried before the result is called wrong.
  function automatic void take_result(gain_result_t r);
    int c = int'(r.chan);
    gain_expect_t e;
    bit ok;
    results_seen++;
    last_result_cycle = cycle;
    if (trace_chan == c)
      $display("trace: cycle %0d result gen %0d mode %0d T %0d loop %0d/%0d/%0d", cycle, r.gen, r.mode, r.set.t,
               r.set.mode, r.set.pll_states, r.set.fll_states);
    if (c >= NumChannels) begin
      check(0, $sformatf("result for channel %0d", c));
      return;
    end
    // A result that passed its generation check in the cycle of a command, or that was
    // already waiting at the output, may carry the old generation.
    if (int'(r.gen) != int'(generation[c]) && (old_gen_allowed[c] > 0 || valid_since <= cmd_cycle[c] + 3)) begin
      if (old_gen_allowed[c] > 0) old_gen_allowed[c]--;
      results_stale++;
      check(1, "");
      return;
    end
    if (unchecked[c]) begin
      unchecked_results[c]++;
      return;
    end
    if (expected[c].size() == 0) begin
      check(0, $sformatf("channel %0d: result (gen %0d, mode %0d, T %0d) that the model did not expect",
                         c, r.gen, r.mode, r.set.t));
      return;
    end
    e = expected[c].pop_front();
    ok = result_matches(r, e, 0);
    if (!ok && e.t_high != e.t_low && int'(r.set.t) == e.t_high) begin
      gain_expect_t alt = model.predict(c, e.t_high);
      if (result_matches(r, alt, 0)) begin
        e = alt;
        ok = 1;
      end
    end
    if (!ok && e.level_alt != e.level) begin
      gain_expect_t alt = model.predict(c, 0, e.level_alt);
      if (result_matches(r, alt, 0)) begin
        e = alt;
        ok = 1;
      end
    end
    void'(result_matches(r, e, 1));
    check(ok, $sformatf("channel %0d result checked", c));
    if (model.commit(e, int'(r.set.t), e.level)) begin
      gain_expect_t next;
      if (model.level_moves(c, next)) expected[c].push_back(next);
    end
    t_seen[int'(r.set.t)]++;
    modes_seen[e.mode]++;
    forms_seen[$sformatf("%0d/%0d/%0d%s", e.loop_mode, e.pll_states, e.fll_states, e.kalman ? "k" : "")]++;
    log_set(r, e);
  endfunction

  // Sets for the closed-loop bandwidth check, in the line format of check_bandwidth.py
  function automatic void log_set(gain_result_t r, gain_expect_t e);
    int fd;
    real epoch = real'(model.chan[e.chan].epoch_ms) * 1.0e-3;
    real ti = real'(r.set.t) * epoch;
    real bn = real'(r.bn) / 256.0;
    bit pll = (e.loop_mode == int'(ModePll));
    if (set_file == "" || e.kalman) return;
    fd = $fopen(set_file, "a");
    if (fd == 0) return;
    $fwrite(fd, "gain_%s %0d %0d %0d %0d 0 %.9e %.9e %.6f %.6f 0 %0d 1",
            test_name, e.chan, r.set.mode, r.set.pll_states, r.set.fll_states, ti, ti / 2.0,
            pll ? bn : 0.0, e.fll_bn, r.set.t);
    $fwrite(fd, " %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d 0 0 0 0\n",
            r.set.gc.mant, r.set.gc.expo, r.set.gf.mant, r.set.gf.expo, r.set.gr.mant,
            r.set.gr.expo, r.set.hf.mant, r.set.hf.expo, r.set.hr.mant, r.set.hr.expo);
    $fclose(fd);
  endfunction

  // Stimulus

  task automatic send_cmd(chan_op_e op, int c, int gen, band_e band = BandL1);
    cmd_burst(op, c, 1, gen, band);
  endtask

  // Status words keep four cycles apart
  task automatic send_status(int c, chan_mode_e mode, real cn0_dbhz, bit synced = 0,
                             int period = 1, int pilot = -1, bit aid_on = 0, bit restart = 0,
                             int gen = -1);
    gain_status_t word = '0;
    if (gen < 0 && !model.chan[c].has_status) restart = 1;
    status_lock.get(1);
    word.chan = chan_t'(c);
    word.gen = (gen < 0) ? generation[c] : gen_t'(gen);
    word.mode = mode;
    word.restart = restart;
    word.cn0 = Cn0W'($rtoi(cn0_dbhz * 16.0 + 0.5));
    // Without a period and a component given, the status stands for a pilot with no
    // secondary code
    word.pilot = (pilot < 0) ? (period < 2) : pilot[0];
    word.synced = synced;
    word.period = PeriodW'(period);
    word.aid_on = aid_on;
    @(negedge clk);
    while (cycle < last_status_cycle + 4) @(negedge clk);
    status <= word;
    status_valid <= 1'b1;
    last_status_cycle = cycle;
    @(negedge clk);
    status_valid <= 1'b0;
    if (trace_chan == c)
      $display("trace: cycle %0d status gen %0d mode %0d cn0 %0d synced %0d period %0d aid %0d restart %0d", cycle,
               word.gen, word.mode, word.cn0, word.synced, word.period, word.aid_on, word.restart);
    if (model.status(word)) begin
      push_expected(c);
    end else if (model.chan[c].aid_check) begin
      gain_expect_t e;
      if (model.level_moves(c, e)) expected[c].push_back(e);
    end
    status_lock.put(1);
  endtask

  task automatic send_jerk(int c, real jerk_mps3);
    aid_jerk_t word;
    word.chan = chan_t'(c);
    word.jerk = JerkW'($rtoi(jerk_mps3 * 256.0 + 0.5));
    @(negedge clk);
    jerk <= word;
    jerk_valid <= 1'b1;
    @(negedge clk);
    jerk_valid <= 1'b0;
    if (trace_chan == c) $display("trace: cycle %0d jerk %0d", cycle, word.jerk);
    if (model.jerk(word)) begin
      gain_expect_t e;
      if (model.level_moves(c, e)) expected[c].push_back(e);
    end
  endtask

  // Commands in consecutive cycles
  task automatic cmd_burst(chan_op_e op, int first, int count, int gen, band_e band);
    cmd_lock.get(1);
    for (int c = first; c < first + count; c++) begin
      chan_cmd_t command = '0;
      command.op = op;
      command.chan = chan_t'(c);
      command.gen = gen_t'(gen);
      command.track.band = band;
      @(negedge clk);
      cmd <= command;
      cmd_valid <= 1'b1;
      generation[c] = gen_t'(gen);
      cmd_cycle[c] = cycle;
      if (trace_chan == c) $display("trace: cycle %0d command %0d gen %0d band %0d", cycle, op, gen, band);
      if (result_valid && int'(result.chan) == c) old_gen_allowed[c]++;
      expected[c].delete();
      if (op == CmdStart) begin
        model.start(command);
        if (model.may_trigger(c)) push_expected(c);
      end else begin
        model.stop(command);
      end
    end
    @(negedge clk);
    cmd_valid <= 1'b0;
    cmd_lock.put(1);
  endtask

  // Waits until the channel has no request, no solve and no result left
  task automatic settle(int c, int limit_cycles = 2000000);
    logic [31:0] word;
    longint start = cycle;
    while (expected[c].size() > 0) begin
      @(negedge clk);
      if (cycle - start > limit_cycles) begin
        check(0, $sformatf("channel %0d: %0d results missing after %0d cycles", c, expected[c].size(), limit_cycles));
        expected[c].delete();
      end
    end
    do begin
      reg_read(chan_addr(c, ChanStatusOffset), word);
      if (cycle - start > limit_cycles) begin
        check(0, $sformatf("channel %0d stays busy, GAIN_CHAN_STATUS 0x%08x", c, word));
        break;
      end
    end while (word[16] || word[17]);
    repeat (8) @(negedge clk);
  endtask

  task automatic settle_all();
    for (int c = 0; c < NumChannels; c++) settle(c);
  endtask

  // Table III and Table V rows, programmed as the specification states them
  task automatic program_tables();
    for (int r = 0; r < NumRows; r++)
      for (int w = 0; w < 8; w++) reg_write(CoefAddr + RegAddrW'(r * 32 + w * 4), table_word(r, w));
  endtask

  // One row of chosen coefficients on every row, for the interval tests
  task automatic program_flat(real b1, real mu1);
    for (int r = 0; r < 12; r++) begin
      reg_write(CoefAddr + RegAddrW'(r * 32) + 0, real_word(b1));
      reg_write(CoefAddr + RegAddrW'(r * 32) + 4, slope_word(mu1));
      reg_write(CoefAddr + RegAddrW'(r * 32) + 8, real_word(b1));
      reg_write(CoefAddr + RegAddrW'(r * 32) + 12, slope_word(mu1));
    end
  endtask

  function automatic logic [31:0] ctrl_word(bit enable, bit osc, int pll_states, int start_fll,
                                            int fallback_fll, int adaptive_fll = 0, int start_pll = 0,
                                            bit start_kalman = 0, int pullin_fll = 0, int entry_fll = 0);
    return {2'(entry_fll), 1'b0, start_kalman, 2'd0, 2'(start_pll), 2'd0, 2'(pullin_fll), 2'd0, 2'(adaptive_fll), 2'd0,
            2'(fallback_fll), 2'd0, 2'(start_fll), 2'd0, 2'(pll_states), 2'd0, osc, enable};
  endfunction

  function automatic logic [31:0] chan_cfg_word(bit host, bit kalman, int epoch_ms);
    return {20'd0, 4'(epoch_ms), 6'd0, kalman, host};
  endfunction

  // Tests

  `include "tb_gain_tests.svh"

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("TABLE=%s", table_file));
    void'($value$plusargs("SETFILE=%s", set_file));
    void'($value$plusargs("READY=%d", ready_percent));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    void'($value$plusargs("TRACE=%d", trace_chan));
    // Reset falls just after time zero, so the asynchronous reset sees an edge
    #1ps rst_n = 1'b0;
    model = new(NumChannels);
    for (int c = 0; c < NumChannels; c++) begin
      generation[c] = '0;
      old_gen_allowed[c] = 0;
      cmd_cycle[c] = -100;
      unchecked[c] = 0;
      unchecked_results[c] = 0;
    end
    if (!model.load_table(table_file)) begin
      check(0, $sformatf("cannot read the correction table %s", table_file));
    end else begin

      repeat (6) @(posedge clk);
      rst_n <= 1'b1;
      repeat (2) @(posedge clk);

      case (test_name)
        "regs": test_regs();
        "modes": test_modes();
        "interval": test_interval();
        "qa_rows": test_qa_rows();
        "aid_switch": test_aid_switch();
        "kalman": test_kalman();
        "restart": test_restart();
        "budget": test_budget();
        "random": test_random();
        default: check(0, $sformatf("unknown test %s", test_name));
      endcase

      repeat (20) @(posedge clk);
      for (int c = 0; c < NumChannels; c++)
        check(expected[c].size() == 0, $sformatf("channel %0d: %0d expected results never came", c, expected[c].size()));
    end
    $display("gain %s: %0d results checked (%0d stale), worst relative error %.2e PIF, %.2e Kalman, %.2e bn, %0d limit pulses, %0d cycles",
             test_name, results_seen, results_stale, worst_gain_error, worst_kalman_error, worst_bn_error, limit_pulses, cycle);
    foreach (modes_seen[m]) $display("gain %s: mode %0d, %0d sets", test_name, m, modes_seen[m]);
    foreach (forms_seen[f]) $display("gain %s: loop mode/PLL/FLL %s, %0d sets", test_name, f, forms_seen[f]);
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
