// Aiding and handover tests, included in tb_top

// Scenario
localparam int AidChan = 12;
localparam int AidL5Chan = 45;
localparam int AidSpareChan = 30;
localparam int AidCodeChips = 63;
localparam int AidL5Chips = 630;
localparam int AidL1SecBase = 'h700;
localparam int AidL5DataSecBase = 'h704;
localparam int AidL5PilotSecBase = 'h708;
localparam real AidCn0 = 58.0;
localparam real AidDoppler = 1800.0;
localparam real AidAccel = 98.0;  // m/s^2, 515 Hz/s at L1
localparam real AidJerk = 98.0;  // m/s^3
localparam real AidPllBn = 1000.0;
localparam real AidAssistBw = 20.0;
localparam real AidDllBn = 20.0;
localparam real AidInterBandDelay = 1.5e-6;
localparam real AidRecordPeriod = 0.5e-3;
localparam real AidRecordLatency = 0.1e-3;
localparam real AidFreqNoise = 0.5;
localparam real AidRateNoise = 2.0;
localparam logic [19:0] AidStatusReg = RegionAid + 20'h000;
localparam logic [19:0] AidAcceptReg = RegionAid + 20'h004;
localparam logic [19:0] AidIdleReg = RegionAid + 20'h008;
localparam logic [19:0] AidMalformedReg = RegionAid + 20'h00C;
localparam logic [19:0] ChanHandoverReg = 20'h090;
localparam logic [19:0] ChanHandoverOffsetReg = 20'h094;
localparam logic [31:0] StatusHandoverRefused = 32'h200;
localparam logic [31:0] StatusAidOn = 32'h400;
localparam logic [31:0] StatusHandoverBusy = 32'h800;
localparam logic [31:0] L1SecPattern = 32'b00000100110101001110;
localparam logic [31:0] L5DataSecPattern = 32'b0000110101;

// Pass bounds
localparam real AidPhaseRmsBound = 15.0;
localparam real AidPhaseMaxBound = 45.0;
localparam real AidSlipBound = 0.25;
localparam real AidFreqMeanBound = 15.0;
// The target's window is 60 epochs, over which the mean of a 1,000 Hz loop's frequency
// noise (55 Hz rms per update in top_closed_loop) still spreads by about 7 Hz
localparam real AidTargetFreqBound = 25.0;
// The capture resolves the source's epoch start to one sample (0.21 L5 chip) and the
// offset rounds to half a sample, so the target can start 0.32 chip off the L5 code. The
// 20 Hz DLL then needs about 12 ms per time constant.
localparam real AidStartCodeBound = 0.35;
localparam real AidCodeBound = 0.2;

// With an aiding or capture command on the core's command stream in cycle t, the first
// pass that sees it processes sample n, the first of the channel's slot shown from t + 1
// on. An aiding command folds into the state of n + 1, and a capture answers at the first
// epoch that ends on n or later.
typedef struct {
  longint cycle;
  chan_cmd_t cmd;
} aid_landing_t;

aid_landing_t aid_landings[$];
longint aid_clock = 0;
longint aid_fold_index[NumChannels][$];
int unsigned aid_cmds_seen;
int unsigned aid_captures_seen;

// Well-formed records taken on the stream against CmdAid commands, for the FIFO bound
longint aid_records_in;
longint aid_cmds_out;
bit aid_occupancy_watch;
int unsigned aid_ready_low_wrong;
int unsigned aid_ready_high_wrong;
int unsigned aid_full_cycles;

always @(posedge clk) begin
  aid_clock++;
  if (rst_n && u_dut.u_core.cmd_valid &&
      u_dut.u_core.cmd.op inside {CmdAid, CmdCapture}) begin
    aid_landing_t landing;
    landing.cycle = aid_clock;
    landing.cmd = u_dut.u_core.cmd;
    aid_landings.push_back(landing);
    if (landing.cmd.op == CmdAid) aid_cmds_seen++;
    else aid_captures_seen++;
  end
  if (rst_n && u_dut.u_core.slot_valid)
    for (int k = 0; k < aid_landings.size(); k++)
    if (aid_clock >= aid_landings[k].cycle + 1 &&
        u_dut.u_core.slot == 3'(int'(aid_landings[k].cmd.chan) % 8)) begin
      lgn_model_action action;
      action = new();
      action.index = longint'(u_dut.u_core.sample_bus.index) +
          ((aid_landings[k].cmd.op == CmdAid) ? 1 : 0);
      action.chan = aid_landings[k].cmd.chan;
      action.gen = aid_landings[k].cmd.gen;
      action.aid = aid_landings[k].cmd.op == CmdAid;
      action.capture = aid_landings[k].cmd.op == CmdCapture;
      action.terms = aid_landings[k].cmd.aid;
      if (action.aid) aid_fold_index[action.chan].push_back(action.index);
      queue_model_action(action);
      aid_landings.delete(k);
      k--;
    end

  // FIFO occupancy bound: records in minus commands out, with one record in channel
  // control's hands and one in the command pipeline
  if (rst_n && aid_occupancy_watch) begin
    longint held;
    held = aid_records_in - aid_cmds_out;
    if (aid.tready === 1'b0 && held < 8) aid_ready_low_wrong++;
    if (aid.tready === 1'b1 && held > 10) aid_ready_high_wrong++;
    if (aid.tready === 1'b0) aid_full_cycles++;
  end
  if (rst_n && aid.tvalid && aid.tready && aid.tlast) aid_records_in++;
  if (rst_n && u_dut.u_core.cmd_valid && u_dut.u_core.cmd.op == CmdAid) aid_cmds_out++;
end

// Actions are taken in index order. A second aiding command that the same pass takes
// replaces the first, as the bank keeps one waiting command per channel.
function automatic void queue_model_action(lgn_model_action action);
  int k;
  if (action.aid)
    foreach (model_actions[j])
    if (model_actions[j].aid && model_actions[j].chan == action.chan &&
        model_actions[j].index == action.index) begin
      model_actions[j] = action;
      return;
    end
  k = model_actions.size();
  while (k > 0 && model_actions[k-1].index > action.index) k--;
  model_actions.insert(k, action);
endfunction

// Expected command of a record for a running channel
function automatic chan_cmd_t aid_cmd(lgn_aid_record r, int band);
  chan_cmd_t cmd;
  cmd = '0;
  cmd.op = CmdAid;
  cmd.chan = chan_t'(r.chan);
  cmd.gen = generation[r.chan];
  cmd.aid.on = r.on;
  if (r.on) begin
    cmd.aid.freq = AidFreqW'((band == 1) ? lgn_aid_units::to_l5(r.freq) : r.freq);
    cmd.aid.rate = AidRateW'((band == 1) ? lgn_aid_units::to_l5(longint'(r.rate)) : r.rate);
  end
  return cmd;
endfunction

int unsigned aid_expect_accept;
int unsigned aid_expect_idle;
int unsigned aid_expect_malformed;

// A record and what channel control must do with it
function automatic void send_aid(lgn_aid_record r, int band, bit running);
  aid_stream.send(r);
  if (r.malformed()) aid_expect_malformed++;
  else if (running) begin
    aid_expect_accept++;
    expected_cmds.push_back(aid_cmd(r, band));
  end else aid_expect_idle++;
endfunction

task automatic check_aid_counts();
  host.read_expect(AidAcceptReg, aid_expect_accept, 32'hFFFF);
  host.read_expect(AidIdleReg, aid_expect_idle, 32'hFFFF);
  host.read_expect(AidMalformedReg, aid_expect_malformed, 32'hFFFF);
endtask

function automatic void reset_aid_counts();
  aid_expect_accept = 0;
  aid_expect_idle = 0;
  aid_expect_malformed = 0;
endfunction

task automatic wait_stream_drained();
  aid_stream.wait_idle();
  repeat (200) @(posedge clk);
endtask

function automatic lgn_aid_record fixed_record(int c, bit on, real doppler_hz, real rate_hz_s);
  lgn_aid_record r;
  r = new(c, on);
  r.freq = lgn_aid_units::freq_word(doppler_hz);
  r.rate = lgn_aid_units::rate_word(rate_hz_s);
  r.jerk = 100;
  return r;
endfunction

// Open-loop channel on a C/A style signal of its band
task automatic open_loop_channel(int c, int band, int prn, real doppler_hz, longint start);
  lgn_code code;
  lgn_signal s;
  lgn_chan_setup setup;
  if (band == 0) code = lgn_ca_codes::make(prn, AidCodeChips);
  else code = lgn_l5_codes::make($sformatf("l5_%0d", prn), 'h0100 + prn, 255, 200);
  s = add_signal($sformatf("sv%0d", prn), band, code, null, doppler_hz, 3.7 * prn, Cn0);
  setup = follow(s, c, start);
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  configure(setup);
  start_channel(setup);
endtask

// Records for idle and armed channels are dropped and counted, AID_DROP is raised, and a
// running channel of each band takes its terms
task automatic test_aid_idle();
  longint start, far_start;
  lgn_chan_setup armed;
  lgn_code code;
  lgn_signal s;
  logic [31:0] value;
  bring_up();
  reset_aid_counts();
  host.write_ok(20'h014, 32'h1 << IrqAidDrop);
  host.read_expect(AidStatusReg, 0);
  check_aid_counts();

  // idle channel
  send_aid(fixed_record(AidSpareChan, 1, 500.0, 10.0), 0, 0);
  send_aid(fixed_record(AidSpareChan, 0, 0.0, 0.0), 0, 0);
  wait_stream_drained();
  check_aid_counts();
  host.read_expect(20'h010, 32'h1 << IrqAidDrop, 32'h1 << IrqAidDrop);
  results.check(irq == 1, "irq_o low with AID_DROP set and enabled");
  host.write_ok(20'h010, 32'h1 << IrqAidDrop);
  host.read_expect(20'h010, 0, 32'h1 << IrqAidDrop);

  // armed channel, with its start far ahead
  code = lgn_ca_codes::make(7, AidCodeChips);
  s = add_signal("g07", 0, code, null, -900.0, 11.0, Cn0);
  far_start = future_index(400_000);
  armed = follow(s, AidSpareChan + 1, far_start);
  lgn_scenario::set_comp(armed.comp[0], code, 0, 0);
  armed.compute_start_states();
  configure(armed);
  start_channel(armed);
  check_status(AidSpareChan + 1, 1, generation[AidSpareChan+1]);
  send_aid(fixed_record(AidSpareChan + 1, 1, -900.0, 0.0), 0, 0);
  wait_stream_drained();
  check_aid_counts();
  host.read_expect(20'h010, 32'h1 << IrqAidDrop, 32'h1 << IrqAidDrop);

  // running channels of both bands take their terms, folded on one sample
  start = future_index(600);
  open_loop_channel(AidChan, 0, 3, 1200.0, start);
  open_loop_channel(AidL5Chan, 1, 4, -700.0, start + 17);
  wait_index(start + 3000);
  host.write_ok(20'h010, 32'h1 << IrqAidDrop);
  send_aid(fixed_record(AidChan, 1, 1200.0, 40.0), 0, 1);
  send_aid(fixed_record(AidL5Chan, 1, -937.4, -25.0), 1, 1);
  wait_stream_drained();
  read_status(AidChan, value);
  results.check((value & StatusAidOn) != 0, $sformatf("STATUS 0x%08h of an aided channel", value));
  read_status(AidL5Chan, value);
  results.check((value & StatusAidOn) != 0, $sformatf("STATUS 0x%08h of an aided channel", value));
  wait_index(start + 9000);
  send_aid(fixed_record(AidChan, 1, 1210.0, -40.0), 0, 1);
  send_aid(fixed_record(AidL5Chan, 0, 0.0, 0.0), 1, 1);
  wait_stream_drained();
  read_status(AidL5Chan, value);
  results.check((value & StatusAidOn) == 0, $sformatf("STATUS 0x%08h after aiding off", value));
  host.read_expect(20'h010, 0, 32'h1 << IrqAidDrop);

  // a stopped channel drops again
  stop_channel(AidChan);
  send_aid(fixed_record(AidChan, 1, 1200.0, 0.0), 0, 0);
  wait_stream_drained();
  check_aid_counts();
  host.read_expect(20'h010, 32'h1 << IrqAidDrop, 32'h1 << IrqAidDrop);
  wait_index(start + 15000);
  stop_channel(AidSpareChan + 1);
  results.check(aid_fold_index[AidL5Chan].size() == 2, $sformatf(
                "%0d aiding commands landed on the L5 channel", aid_fold_index[AidL5Chan].size()));
  check_dump_count(AidL5Chan, 10);

  // a record that meets a STOP of its channel goes out with the old generation when it is
  // decided before the write's command, and is dropped after it
  begin
    lgn_aid_record r;
    r = fixed_record(AidL5Chan, 1, -900.0, 0.0);
    optional_cmds.push_back(aid_cmd(r, 1));
    aid_stream.send(r);
    stop_channel(AidL5Chan);
    wait_stream_drained();
    if (optional_cmds.size() == 0) aid_expect_accept++;
    else aid_expect_idle++;
    $display("record against a STOP: %s", (optional_cmds.size() == 0) ? "sent before the stop" :
                                                                          "dropped");
    optional_cmds.delete();
    check_aid_counts();
  end
endtask

// Malformed records among good ones: dropped at the stream and counted once each
task automatic test_aid_malformed();
  longint start;
  lgn_aid_record r;
  bring_up();
  reset_aid_counts();
  aid_stream.gap_chance = 0.3;
  start = future_index(600);
  open_loop_channel(AidChan, 0, 5, 800.0, start);
  wait_index(start + 100);
  for (int k = 0; k < 24; k++) begin
    r = fixed_record(AidChan, 1, 800.0 + 3.0 * k, 20.0 - k);
    case (k % 6)
      1: r.extra_beats = 1;
      2: r.reserved[7] = 1;
      3: r.reserved[96+rng.range(0, 31)] = 1;
      4: r.extra_beats = 2;
      default: ;
    endcase
    send_aid(r, 0, 1);
  end
  // a lone beat with tlast low, closed by a good-looking beat, is one malformed record
  aid_stream.send_beat(fixed_record(AidChan, 1, 1.0, 0.0).beat(), 0);
  aid_stream.send_beat(fixed_record(AidChan, 1, 2.0, 0.0).beat(), 1);
  aid_expect_malformed++;
  send_aid(fixed_record(AidChan, 0, 0.0, 0.0), 0, 1);
  wait_stream_drained();
  check_aid_counts();
  host.read_expect(AidStatusReg, 0);
  wait_index(start + 12000);
  check_dump_count(AidChan, 3);
endtask

// A burst faster than channel control drains it: tready falls exactly while the FIFO is
// full, and every record comes out once and in order
task automatic test_aid_backpressure();
  longint start;
  logic [31:0] value;
  int unsigned levels_seen[9];
  int unsigned full_reads;
  bit polling;
  bring_up();
  reset_aid_counts();
  start = future_index(600);
  open_loop_channel(AidChan, 0, 6, 1500.0, start);
  open_loop_channel(AidL5Chan, 1, 8, 300.0, start + 5);
  wait_index(start + 100);
  host.max_delay = 0;
  aid_records_in = 0;
  aid_cmds_out = 0;
  aid_ready_low_wrong = 0;
  aid_ready_high_wrong = 0;
  aid_full_cycles = 0;
  aid_occupancy_watch = 1;
  foreach (levels_seen[k]) levels_seen[k] = 0;
  full_reads = 0;
  for (int k = 0; k < 160; k++) begin
    int c;
    c = (k % 3 == 2) ? AidL5Chan : AidChan;
    send_aid(fixed_record(c, 1, 1500.0 + real'(k), real'(k % 17)), (c == AidL5Chan) ? 1 : 0, 1);
  end

  // level polls, which also hold channel control off in their execute and answer stages
  polling = 1;
  while (aid_stream.busy()) begin
    host.read_ok(AidStatusReg, value);
    results.check(value[3:0] <= 8 && value[8] == (value[3:0] == 8), $sformatf(
                  "AID_STATUS 0x%08h", value));
    if (value[3:0] <= 8) levels_seen[value[3:0]]++;
    if (value[8]) full_reads++;
    host.read_ok(RegionChannel + 20'(AidSpareChan * 'h100) + 20'h04, value);
  end
  wait_stream_drained();
  aid_occupancy_watch = 0;
  $display("tready low %0d cycles (longest run %0d), full in %0d of the level reads",
           aid_stream.stalled_cycles, aid_stream.longest_stall, full_reads);
  foreach (levels_seen[k]) $display("  AID_STATUS level %0d read %0d times", k, levels_seen[k]);
  results.check(aid_stream.stalled_cycles > 0, "the burst never filled the FIFO");
  results.check(aid_ready_low_wrong == 0, $sformatf(
                "tready low in %0d cycles with fewer than 8 records held", aid_ready_low_wrong));
  results.check(aid_ready_high_wrong == 0, $sformatf(
                "tready high in %0d cycles with more than 10 records held", aid_ready_high_wrong));
  results.check(aid_stream.records_taken == 160, $sformatf(
                "%0d records taken of 160", aid_stream.records_taken));
  results.check(aid_cmds_out == 160, $sformatf("%0d aiding commands for 160 records", aid_cmds_out));
  check_aid_counts();
  host.read_expect(AidStatusReg, 0);
  wait_index(start + 12000);
endtask

// Reset in mid-stream: tready low in reset, a record offered in the first cycle after
// reset is taken once tready rises, and the counters count only what came after
task automatic test_aid_reset();
  longint release_cycle, first_taken;
  int unsigned before_reset;
  bring_up();
  reset_aid_counts();
  aid_stream.gap_chance = 0.5;
  for (int k = 0; k < 40; k++) send_aid(fixed_record(AidSpareChan, 1, real'(k), 0.0), 0, 0);
  while (aid_stream.records_taken < 12) @(posedge clk);
  @(posedge clk);
  before_reset = aid_stream.records_taken;

  // reset with beats still waiting, which the master drops
  rst_n <= 0;
  host.idle();
  aid_stream.flush();
  repeat (12) @(posedge clk);
  results.check(aid.tready === 1'b0, "tready not low in reset");
  results.check(aid_stream.ready_in_reset == 0, $sformatf(
                "tready not low in %0d cycles of reset", aid_stream.ready_in_reset));

  // one record offered in the first cycle after reset, set up away from the clock edge
  // so that the master's own reset branch does not race it
  aid_stream.clear_log();
  reset_aid_counts();
  expected_cmds.delete();
  aid_stream.gap_chance = 0.0;
  send_aid(fixed_record(AidSpareChan, 1, 77.0, 0.0), 0, 0);
  @(negedge clk);
  release_cycle = aid_stream.cycle;
  rst_n = 1;
  aid.tdata = aid_stream.pending_data[0];
  aid.tlast = aid_stream.pending_last[0];
  aid.tvalid = 1;
  @(posedge clk);
  results.check(aid.tready === 1'b0, "tready high in the first cycle after reset");
  while (aid_stream.records_taken < 1) @(posedge clk);
  first_taken = aid_stream.taken_cycle[0];
  $display("%0d records taken before the reset; first beat after reset taken on edge %0d after release",
           before_reset, first_taken - release_cycle);
  // tready rises on the third rising edge after the release, so the beat goes on the fourth
  results.check(first_taken - release_cycle <= 4, $sformatf(
                "first beat after reset taken on edge %0d after release", first_taken - release_cycle));
  for (int k = 0; k < 20; k++) send_aid(fixed_record(AidSpareChan, k % 2, real'(k), 0.0), 0, 0);
  wait_stream_drained();
  check_aid_counts();
  host.read_expect(AidStatusReg, 0);
endtask

// Signals of one satellite in both bands on one trajectory, and their truth
longint aid_l1_bind;  // raw sample of trajectory time zero
lgn_trajectory aid_traj;
lgn_signal aid_l1;
lgn_signal aid_l5;
lgn_code aid_l1_code;
lgn_code aid_l5_data;
lgn_code aid_l5_pilot;

function automatic real aid_true_phase(lgn_signal s, longint n);
  return s.traj_carrier_phase(n + index_offset - front_end.count);
endfunction

function automatic real aid_true_freq(lgn_signal s, longint n);
  return s.traj_carrier_cps(n + index_offset - front_end.count);
endfunction

function automatic real aid_true_code(lgn_signal s, longint n);
  return s.traj_code_phase(n + index_offset - front_end.count);
endfunction

// L1 C/A style signal with a 20-bit secondary code on its data component, and the L5
// signal of the same satellite, delayed by the inter-band delay, with its epochs aligned
task automatic aid_make_signals(real speed, real accel, real jerk, bit with_l5);
  real code0;
  aid_traj = new(speed, accel, jerk);
  aid_l1_code = lgn_ca_codes::make(9, AidCodeChips);
  aid_l1_code.set_secondary(20, L1SecPattern);
  code0 = 40.0 * AidCodeChips + 11.3;
  aid_l1 = add_signal("g09", 0, aid_l1_code, null, 0.0, code0, AidCn0);
  aid_l1.follow_trajectory(aid_traj, 0.0);
  if (!with_l5) begin
    load_secondary(aid_l1_code, AidL1SecBase);
    return;
  end
  aid_l5_data = lgn_l5_codes::make("i5", 'h0A11, AidL5Chips, 8190);
  aid_l5_data.set_secondary(10, L5DataSecPattern);
  aid_l5_pilot = lgn_l5_codes::make("q5", 'h1B22, AidL5Chips, 8190);
  aid_l5_pilot.set_secondary(20, L1SecPattern);
  aid_l5 = add_signal("l5_09", 1, aid_l5_data, aid_l5_pilot, 0.0,
                      10.0 * code0 - lgn_band_info::chip_hz[1] * AidInterBandDelay, AidCn0);
  aid_l5.follow_trajectory(aid_traj, AidInterBandDelay);

  // the front end runs on during register writes, so both signals are bound first
  load_secondary(aid_l1_code, AidL1SecBase);
  load_secondary(aid_l5_data, AidL5DataSecBase);
  load_secondary(aid_l5_pilot, AidL5PilotSecBase);
endtask

// PLL set of top_closed_loop: an FLL-assisted third-order PLL in loop mode 1
task automatic aid_pll_set(int c, int band, gen_t gen);
  real ti, ts, w0, fll_assist, dll;
  ti = epoch_samples(band, (band == 0) ? AidCodeChips : AidL5Chips) / LgnSampleRate;
  ts = 1.0 / LgnSampleRate;
  w0 = AidPllBn / 0.7845;
  fll_assist = 4.0 * AidAssistBw * ti * ts / (ti / 2.0);
  dll = 2.0 * (4.0 * AidDllBn) * 0.5 * ts;
  host.write_ok(RegionTrackChannel + 20'(c * 'h100) + 20'h00, 32'h10);
  load_gain_set(c, 32'h0101_3101, 2.4 * w0 * ts, 1.1 * w0 * w0 * ti * ts,
                w0 * w0 * w0 * ti * ts * ts, fll_assist, 0.0, dll, gen);
endtask

// L1 channel started on the signal with its exact carrier, phase and code, locked at once
task automatic aid_start_l1(longint start);
  lgn_chan_setup setup;
  real phase;
  longint n;
  phase = aid_true_phase(aid_l1, start);
  aid_l1.traj_phase0 -= phase - $floor(phase);
  setup = follow(aid_l1, AidChan, start);
  setup.carr_freq = lgn_band_info::word48(aid_true_freq(aid_l1, start));
  setup.carr_rate = lgn_aid_units::rate_word(aid_traj.rate_hz_s(real'(start + index_offset -
                                                                        aid_l1_bind) / LgnSampleRate));
  lgn_scenario::set_comp(setup.comp[0], aid_l1_code, 0, AidL1SecBase);
  n = longint'($floor(aid_true_code(aid_l1, start) / real'(AidCodeChips)));
  setup.comp[0].sec_index = int'(n % 20);
  setup.compute_start_states();
  configure(setup);
  aid_pll_set(AidChan, 0, generation[AidChan] + 1);
  start_channel(setup);
  results.check(raw_count - index_offset < start, "L1 channel started after its start index");
endtask

// Inertial source feeding the stream while aid_feed_on is set
bit aid_feed_on;
lgn_aid_source aid_source;

task automatic aid_feed(int band);
  while (aid_feed_on) begin
    lgn_aid_record r;
    wait_samples(200);
    r = aid_source.poll(real'(raw_count - aid_l1_bind) / LgnSampleRate);
    if (r != null && aid_feed_on) send_aid(r, band, 1);
  end
endtask

// Carrier phase of a channel against its signal, sampled from the model's NCO, which the
// dump checks hold to the block's
typedef struct {
  real sum;
  real max;
  int unsigned count;
  bit offset_set;
  real offset;
  real slip_max;
  real freq_sum;
  real freq_bound;
  longint from;
} aid_phase_t;

function automatic void aid_phase_clear(ref aid_phase_t p, input longint from,
                                        input real freq_bound = AidFreqMeanBound);
  p.sum = 0.0;
  p.max = 0.0;
  p.count = 0;
  p.offset_set = 0;
  p.offset = 0.0;
  p.slip_max = 0.0;
  p.freq_sum = 0.0;
  p.from = from;
  p.freq_bound = freq_bound;
endfunction

function automatic void aid_phase_sample(ref aid_phase_t p, input int c, input lgn_signal s);
  longint n;
  real error, unwrapped;
  // the model has processed up to n - 1, so its NCO holds the state of sample n
  n = model_count - index_offset;
  if (n < p.from || !models[c].running) return;
  unwrapped = aid_true_phase(s, n) - nco_phase(models[c].cycles, models[c].theta);
  error = 360.0 * half_cycle_error(unwrapped);
  p.sum += error * error;
  if (magnitude(error) > p.max) p.max = magnitude(error);
  if (!p.offset_set) begin
    p.offset = unwrapped;
    p.offset_set = 1;
  end
  if (magnitude(unwrapped - p.offset) > p.slip_max) p.slip_max = magnitude(unwrapped - p.offset);
  p.freq_sum += word_hz(models[c].total_freq()) - aid_true_freq(s, n) * LgnSampleRate;
  p.count++;
endfunction

task automatic aid_phase_check(aid_phase_t p, string what);
  real rms;
  rms = (p.count > 0) ? $sqrt(p.sum / real'(p.count)) : 0.0;
  $display("%s: phase error rms %0.2f deg, largest %0.2f deg, carrier count moved %0.3f cycles, mean frequency error %0.2f Hz over %0d samples",
           what, rms, p.max, p.slip_max, (p.count > 0) ? p.freq_sum / real'(p.count) : 0.0,
           p.count);
  results.check(p.count > 100, $sformatf("%s: %0d phase samples", what, p.count));
  results.check(rms < AidPhaseRmsBound, $sformatf("%s: rms phase error %0.2f deg", what, rms));
  results.check(p.max < AidPhaseMaxBound, $sformatf("%s: phase error reached %0.2f deg", what,
                                                    p.max));
  results.check(p.slip_max < AidSlipBound, $sformatf(
                "%s: carrier count moved %0.3f cycles against the signal, a slip", what,
                p.slip_max));
  results.check(p.count > 0 && magnitude(p.freq_sum / real'(p.count)) < p.freq_bound,
                $sformatf("%s: mean frequency error %0.2f Hz", what,
                          (p.count > 0) ? p.freq_sum / real'(p.count) : 0.0));
endtask

task automatic aid_track(ref aid_phase_t p, input int c, input lgn_signal s, input longint last_index);
  while (raw_count - index_offset < last_index) begin
    wait_samples(250);
    aid_phase_sample(p, c, s);
  end
endtask

// Prompt of a channel against its signal's code, in chips, from the model's state of the
// sample it holds
function automatic real aid_code_error(int c, lgn_signal s, int unsigned chips);
  longint n;
  real prompt, error;
  n = model_count - index_offset;
  prompt = real'(models[c].epoch_ve) * chips + real'(models[c].code_pos) / 281474976710656.0 -
      real'(models[c].setup.very_early) / 8.0;
  error = prompt - aid_true_code(s, n);
  return error - chips * $floor(error / chips + 0.5);
endfunction

// Aided tracking through a boost: 98 m/s^2 and 98 m/s^3 along the line of sight, the
// jerk reversing after 5 ms, with the inertial source on from 2.5 ms
task automatic test_aid_boost();
  longint start, enable_at, reverse_at, last;
  real epoch_len;
  aid_phase_t phase;
  logic [31:0] value;
  bring_up();
  reset_aid_counts();
  expect_updates = 1;
  epoch_len = epoch_samples(0, AidCodeChips);
  aid_l1_bind = front_end.count;
  aid_make_signals(AidDoppler * lgn_aid_units::l1_wavelength_m, AidAccel, AidJerk, 0);
  start = future_index(3000);
  aid_start_l1(start);

  // source with noise and latency, on from about 3 ms after the start
  aid_source = new(aid_traj, AidChan, AidRecordPeriod, AidRecordLatency, 17);
  aid_source.freq_sigma_hz = AidFreqNoise;
  aid_source.rate_sigma_hz_s = AidRateNoise;
  enable_at = start + 120_000;
  reverse_at = start + 240_000;
  last = start + 380_000;
  aid_source.begin_at(real'(enable_at + index_offset - aid_l1_bind) / LgnSampleRate);
  aid_traj.add_jerk(real'(reverse_at + index_offset - aid_l1_bind) / LgnSampleRate, -AidJerk);
  aid_phase_clear(phase, start + longint'(20.0 * epoch_len));
  aid_feed_on = 1;
  fork
    aid_feed(0);
  join_none
  aid_track(phase, AidChan, aid_l1, enable_at);
  read_status(AidChan, value);
  results.check((value & StatusAidOn) == 0, $sformatf(
                "STATUS 0x%08h before the first record, which comes one latency later", value));
  aid_track(phase, AidChan, aid_l1, last);
  aid_feed_on = 0;
  wait_stream_drained();
  read_status(AidChan, value);
  results.check((value & StatusAidOn) != 0, $sformatf("STATUS 0x%08h with aiding on", value));
  aid_phase_check(phase, "boost, aided");
  results.check(aid_fold_index[AidChan].size() >= 8, $sformatf(
                "%0d aiding commands reached the L1 channel", aid_fold_index[AidChan].size()));
  host.read_expect(RegionTrackChannel + 20'(AidChan * 'h100) + 20'h10, 32'h2, 32'h6);
  check_aid_counts();
  check_dump_count(AidChan, 120);
  $display("stale updates by the model's aiding state: %0d", models[AidChan].stale_updates);
endtask

// Aiding on and then off in a 515 Hz/s ramp: no step in the NCO at either fold, and the
// phase error well inside the pull-out through both
task automatic test_aid_toggle();
  longint start, enable_at, disable_at, last, fold;
  real epoch_len;
  aid_phase_t phase_before, phase_on, phase_after;
  logic [31:0] value;
  bring_up();
  reset_aid_counts();
  expect_updates = 1;
  epoch_len = epoch_samples(0, AidCodeChips);
  aid_l1_bind = front_end.count;
  aid_make_signals(-AidDoppler * lgn_aid_units::l1_wavelength_m, AidAccel, 0.0, 0);
  start = future_index(3000);
  aid_start_l1(start);
  aid_source = new(aid_traj, AidChan, AidRecordPeriod, AidRecordLatency, 23);
  aid_source.freq_sigma_hz = AidFreqNoise;
  aid_source.rate_sigma_hz_s = AidRateNoise;
  enable_at = start + 120_000;
  disable_at = start + 260_000;
  last = start + 400_000;
  aid_source.begin_at(real'(enable_at + index_offset - aid_l1_bind) / LgnSampleRate);

  // unaided, then on
  aid_phase_clear(phase_before, start + longint'(20.0 * epoch_len));
  aid_track(phase_before, AidChan, aid_l1, enable_at);
  aid_feed_on = 1;
  fork
    aid_feed(0);
  join_none
  wait (aid_fold_index[AidChan].size() >= 1);
  fold = aid_fold_index[AidChan][0];
  take_snapshot(AidChan);
  $display("aiding on at sample %0d", fold);
  aid_phase_clear(phase_on, enable_at);
  aid_track(phase_on, AidChan, aid_l1, disable_at);
  read_status(AidChan, value);
  results.check((value & StatusAidOn) != 0, $sformatf("STATUS 0x%08h with aiding on", value));

  // off, sent as an epoch's dump leaves the bank, so that the fold lands before that
  // epoch's update and the update is dropped as stale
  aid_feed_on = 0;
  wait_stream_drained();
  @(posedge clk iff (u_dut.u_core.dump_valid && u_dut.u_core.dump_ready &&
                     u_dut.u_core.dump.chan == AidChan));
  send_aid(aid_source.off_record(), 0, 1);
  wait (aid_fold_index[AidChan].size() == aid_expect_accept);
  fold = aid_fold_index[AidChan][$];
  take_snapshot(AidChan);
  $display("aiding off at sample %0d", fold);
  aid_phase_clear(phase_after, disable_at);
  aid_track(phase_after, AidChan, aid_l1, last);
  read_status(AidChan, value);
  results.check((value & StatusAidOn) == 0, $sformatf("STATUS 0x%08h after aiding off", value));
  feed_models(raw_count - 1);
  check_snapshots();

  aid_phase_check(phase_before, "515 Hz/s, before aiding");
  aid_phase_check(phase_on, "515 Hz/s, aided");
  aid_phase_check(phase_after, "515 Hz/s, after aiding");
  host.read_expect(RegionTrackChannel + 20'(AidChan * 'h100) + 20'h10, 32'h2, 32'h6);
  check_aid_counts();
  check_dump_count(AidChan, 120);
  $display("stale updates by the model's aiding state: %0d", models[AidChan].stale_updates);
  results.check(models[AidChan].stale_updates >= 1, "no update was dropped at the disable fold");
endtask

// Target of a handover: L5 channel on the data component, with its own LFSR start states
function automatic lgn_chan_setup aid_l5_target(int c);
  lgn_chan_setup setup;
  setup = new(c);
  setup.band = 1;
  setup.code_len = AidL5Chips;
  setup.early = 4;
  setup.very_early = 8;
  setup.code_ratio = lgn_band_info::code_ratio(1);
  setup.code_freq = lgn_band_info::word48(lgn_band_info::chip_hz[1] / LgnSampleRate);
  setup.chip = 0;
  lgn_scenario::set_comp(setup.comp[0], aid_l5_data, 0, AidL5DataSecBase);
  lgn_scenario::set_comp(setup.comp[1], aid_l5_pilot, 0, AidL5PilotSecBase);
  setup.comp[0].sec_index = 3;
  setup.comp[1].sec_index = 13;
  setup.compute_start_states();
  return setup;
endfunction

int unsigned aid_handover_captures;

// Handover write with the model's view of it; the model arms the target when it takes
// the source's capture
function automatic lgn_handover aid_expect_handover(int target, int source, longint offset,
                                                    int unsigned skip);
  lgn_handover h;
  h = new(programmed[target], models[target], generation[target] + 1);
  h.offset = offset;
  h.epoch_length = 1;
  h.skip = skip;
  h.if_l1 = if_word[0];
  h.if_l5 = if_word[1];
  models[source].handover = h;
  capture_open[source] = 1;
  capture_gen[source] = generation[source];
  aid_handover_captures = aid_captures_seen;
  defer_start[target] = 1;
  return h;
endfunction

task automatic aid_write_handover(int target, int source, longint offset, int unsigned skip,
                                  output logic [1:0] resp, input int unsigned epoch_length = 1);
  logic [19:0] base;
  base = RegionChannel + 20'(target * 'h100);
  host.write_ok(base + ChanHandoverReg,
                {8'd0, 8'(skip), 4'd0, 4'(epoch_length), 2'd0, 6'(source)});
  host.write_ok(base + ChanHandoverOffsetReg, 32'(offset));
  host.write(base + 20'h88, 32'h4, resp);
endtask

// The handover's start against the model once the model has passed the capture
task automatic aid_check_captures(lgn_handover h, int source);
  results.check(aid_captures_seen - aid_handover_captures == 1 + h.retries, $sformatf(
                "%0d captures of chan %0d for one handover, the model asked %0d",
                aid_captures_seen - aid_handover_captures, source, 1 + h.retries));
  capture_open[source] = 0;
endtask

task automatic aid_check_handover_start(lgn_handover h, int target, int source);
  while (!h.answered) @(posedge clk);
  aid_check_captures(h, source);
  results.check(!h.refused, "model refused the handover");
  if (h.refused) return;
  generation[target] = h.target_gen;
  wait (deferred_starts.size() > 0);
  begin
    chan_cmd_t seen, want;
    seen = deferred_starts.pop_front();
    want = start_cmd(h.start, h.target_gen);
    results.check(same_cmd(seen, want), $sformatf(
                  "handover start: seen index %0d freq %0d rate %0d sec %0d/%0d gen %0d, model index %0d freq %0d rate %0d sec %0d/%0d gen %0d",
                  seen.start_index, $signed(seen.carr_freq), $signed(seen.carr_rate),
                  seen.data.sec_index, seen.pilot.sec_index, seen.gen, want.start_index,
                  $signed(want.carr_freq), $signed(want.carr_rate), want.data.sec_index,
                  want.pilot.sec_index, want.gen));
    $display("handover: capture at %0d epoch %0d, p %0d, target starts at %0d, %0.2f Hz",
             h.capture.index, h.capture.epoch, h.phase, h.start.start_index,
             word_hz(lgn_chan_model::sign_extend(h.start.carr_freq, 48) - if_word[1]));
  end
  defer_start[target] = 0;
endtask

// An L1 channel in phase lock hands over to an L5 channel, which locks on its own loop;
// the start against the model, the L5 track against the trajectory
task automatic test_handover();
  longint start, handover_at, last, offset;
  real epoch_len, shift;
  lgn_chan_setup target;
  lgn_handover h;
  aid_phase_t l1_phase, l5_phase;
  logic [1:0] resp;
  logic [31:0] value;
  longint halted, applied;
  real code_first;
  bit code_first_set;
  bring_up();
  expect_updates = 1;
  epoch_len = epoch_samples(0, AidCodeChips);
  aid_l1_bind = front_end.count;
  aid_make_signals(AidDoppler * lgn_aid_units::l1_wavelength_m, AidAccel, 0.0, 1);
  start = future_index(3000);
  aid_start_l1(start);
  target = aid_l5_target(AidL5Chan);
  configure(target);

  // secondary sync on the source's data component, so that the handover has an epoch phase
  wait_index(start + longint'(5.0 * epoch_len));
  watch_chan = AidChan;
  watch_cmd_cycle.delete();
  expected_cmds.push_back(correct_cmd(AidChan));
  host.write_ok(RegionChannel + 20'(AidChan * 'h100) + 20'h8C, 0);
  host.write_ok(RegionChannel + 20'(AidChan * 'h100) + 20'h88, 32'h100);
  command_landing(halted, applied);
  model_action_at(AidChan, applied - 1, 0, null, 2'b01, 0, 0);
  watch_chan = -1;

  // The prompt of the target must sit on the L5 code at its start: the L5 epoch begins
  // one inter-band delay after the source's, and the VE at chip 0 is one chip ahead of
  // the prompt. One whole epoch later keeps the offset above the never-late minimum, and
  // the prompt epoch that holds the start sample is then the source's own, so no skip.
  // The source claims phase lock once the false-lock block of 32 intervals after its
  // start has run out.
  wait_index(start + longint'(40.0 * epoch_len));
  shift = AidInterBandDelay * LgnSampleRate + epoch_samples(1, AidL5Chips) -
      real'(target.very_early) / 8.0 * LgnSampleRate / lgn_band_info::chip_hz[1];
  offset = longint'($floor(shift + 0.5));
  aid_pll_set(AidL5Chan, 1, generation[AidL5Chan] + 1);
  h = aid_expect_handover(AidL5Chan, AidChan, offset, 0);
  aid_write_handover(AidL5Chan, AidChan, offset, 0, resp);
  results.check(resp == AxiOkay, $sformatf("handover write answered %0d", resp));
  handover_at = raw_count - index_offset;
  read_status(AidL5Chan, value);
  results.check((value & StatusHandoverRefused) == 0, $sformatf(
                "target STATUS 0x%08h right after the handover write", value));
  aid_check_handover_start(h, AidL5Chan, AidChan);
  read_status(AidL5Chan, value);
  results.check((value & (StatusHandoverBusy | StatusHandoverRefused)) == 0 &&
                value[7:4] == generation[AidL5Chan], $sformatf(
                "target STATUS 0x%08h after the handover, expected generation %0d", value,
                generation[AidL5Chan]));

  // both channels tracked against the truth
  code_first_set = 0;
  aid_phase_clear(l1_phase, start + longint'(20.0 * epoch_len));
  aid_phase_clear(l5_phase, handover_at + longint'(40.0 * epoch_len), AidTargetFreqBound);
  last = handover_at + longint'(100.0 * epoch_len);
  while (raw_count - index_offset < last) begin
    wait_samples(250);
    aid_phase_sample(l1_phase, AidChan, aid_l1);
    aid_phase_sample(l5_phase, AidL5Chan, aid_l5);
    if (models[AidL5Chan].running && models[AidL5Chan].processed % 29560 < 250) begin
      if (!code_first_set) begin
        code_first = aid_code_error(AidL5Chan, aid_l5, AidL5Chips);
        code_first_set = 1;
      end
      $display("sample %0d: source prompt %0.4f L1 chips, target prompt %0.4f L5 chips off the code",
               model_count - index_offset, aid_code_error(AidChan, aid_l1, AidCodeChips),
               aid_code_error(AidL5Chan, aid_l5, AidL5Chips));
    end
  end
  aid_phase_check(l1_phase, "handover source");
  aid_phase_check(l5_phase, "handover target");

  // code of the target's prompt against the L5 signal
  begin
    longint n;
    real truth, error;
    feed_models(raw_count - 1);
    n = model_count - index_offset;
    truth = aid_true_code(aid_l5, n);
    error = aid_code_error(AidL5Chan, aid_l5, AidL5Chips);
    $display("target prompt %0.4f chips from the L5 code at sample %0d", error, n);
    results.check(code_first_set && magnitude(code_first) < AidStartCodeBound, $sformatf(
                  "target prompt %0.4f chips off the L5 code at its start", code_first));
    results.check(magnitude(error) < AidCodeBound, $sformatf(
                  "target prompt %0.4f chips off the L5 code", error));
    results.check(models[AidL5Chan].sec_index[0] ==
                      int'(longint'($floor(truth / AidL5Chips)) % 10) ||
                  models[AidL5Chan].sec_index[1] ==
                      int'(longint'($floor(truth / AidL5Chips)) % 20), $sformatf(
                  "target secondary indices %0d/%0d, L5 epoch %0d", models[AidL5Chan].sec_index[0],
                  models[AidL5Chan].sec_index[1], longint'($floor(truth / AidL5Chips))));
  end
  host.read_expect(RegionTrackChannel + 20'(AidL5Chan * 'h100) + 20'h10, 32'h2, 32'h6);
  check_dump_count(AidL5Chan, 90);
endtask

// Target untouched and the refusal flagged
task automatic aid_check_refused(int target, gen_t gen, string what);
  logic [31:0] value;
  read_status(target, value);
  results.check(value[1:0] == 0 && value[7:4] == gen && (value & StatusHandoverRefused) != 0 &&
                (value & StatusHandoverBusy) == 0, $sformatf(
                "%s: target STATUS 0x%08h, expected idle, generation %0d, refused", what, value,
                gen));
  host.read_expect(20'h010, 32'h1 << IrqHandoverRefused, 32'h1 << IrqHandoverRefused);
  host.write_ok(20'h010, 32'h1 << IrqHandoverRefused);
endtask

task automatic aid_configure_idle(int c, int band);
  lgn_chan_setup setup;
  lgn_code code;
  setup = new(c);
  setup.band = band;
  setup.code_len = (band == 0) ? AidCodeChips : 255;
  setup.code_ratio = lgn_band_info::code_ratio(band);
  code = (band == 0) ? lgn_ca_codes::make(c % 32 + 1, AidCodeChips) :
      lgn_l5_codes::make("idle", 'h0200 + c, 255, 200);
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  configure(setup);
endtask

// Handovers that must be refused or answered SLVERR, and one in flight under a second
task automatic test_handover_refused();
  longint start;
  lgn_chan_setup target;
  lgn_handover h;
  logic [1:0] resp;
  logic [31:0] value;
  int l1_target, l5_source, second_target, late_target, cancel_target, unconfigured;
  int e1_source, e1_target;
  bring_up();
  l1_target = AidSpareChan + 2;
  l5_source = AidSpareChan;
  second_target = AidSpareChan + 3;
  late_target = AidSpareChan + 4;
  cancel_target = AidSpareChan + 5;
  e1_source = AidSpareChan + 6;
  e1_target = AidSpareChan + 7;
  unconfigured = 60;
  aid_l1_bind = front_end.count;
  aid_make_signals(AidDoppler * lgn_aid_units::l1_wavelength_m, 0.0, 0.0, 1);
  expect_updates = 1;
  start = future_index(3000);
  aid_start_l1(start);
  open_loop_channel(l5_source, 1, 21, 400.0, start + 3);
  target = aid_l5_target(AidL5Chan);
  configure(target);
  aid_configure_idle(l1_target, 0);
  configure(aid_l5_target(second_target));
  configure(aid_l5_target(late_target));
  wait_index(start + 2000);

  // source idle
  aid_write_handover(AidL5Chan, 50, 3000, 0, resp);
  results.check(resp == AxiOkay, $sformatf("handover from an idle source answered %0d", resp));
  aid_check_refused(AidL5Chan, generation[AidL5Chan], "idle source");

  // source on L5, target on L1
  aid_write_handover(AidL5Chan, l5_source, 3000, 0, resp);
  results.check(resp == AxiOkay, $sformatf("handover from an L5 source answered %0d", resp));
  aid_check_refused(AidL5Chan, generation[AidL5Chan], "L5 source");
  aid_write_handover(l1_target, AidChan, 3000, 0, resp);
  results.check(resp == AxiOkay, $sformatf("handover to an L1 target answered %0d", resp));
  aid_check_refused(l1_target, generation[l1_target], "L1 target");

  // SLVERR: unconfigured target, handover bit with a start
  aid_write_handover(unconfigured, AidChan, 3000, 0, resp);
  results.check(resp == AxiSlvErr, $sformatf("handover to an unconfigured target answered %0d",
                                             resp));
  host.write(RegionChannel + 20'(AidL5Chan * 'h100) + 20'h88, 32'h5, resp);
  results.check(resp == AxiSlvErr, $sformatf("handover with a start answered %0d", resp));
  check_status(unconfigured, 0, 0);

  // only a tracking source hands over, so the rest waits for the source's phase lock,
  // which the false-lock block of 32 intervals holds back after its start
  wait_index(start + longint'(40.0 * epoch_samples(0, AidCodeChips)));
  host.read_ok(RegionTrackChannel + 20'(AidChan * 'h100) + 20'h10, value);
  results.check(value[1] && !value[2], $sformatf(
                "source LOCK_STATUS 0x%08h, expected phase lock without false lock", value));

  // one in flight: a second handover answers SLVERR, the first goes on and clears the
  // refused flag of its target
  h = aid_expect_handover(AidL5Chan, AidChan, 3000, 0);
  aid_write_handover(AidL5Chan, AidChan, 3000, 0, resp);
  results.check(resp == AxiOkay, $sformatf("handover answered %0d", resp));
  read_status(AidL5Chan, value);
  results.check((value & StatusHandoverBusy) != 0 && (value & StatusHandoverRefused) == 0,
                $sformatf("target STATUS 0x%08h with the handover in flight", value));
  aid_write_handover(second_target, AidChan, 3000, 0, resp);
  results.check(resp == AxiSlvErr, $sformatf("second handover in flight answered %0d", resp));
  aid_check_handover_start(h, AidL5Chan, AidChan);
  check_status(second_target, 0, generation[second_target]);
  host.read_expect(20'h010, 0, 32'h1 << IrqHandoverRefused);
  wait_index(h.start.start_index + 100);
  check_status(AidL5Chan, 2, generation[AidL5Chan]);

  // the epoch phase from the bit sync that TRACK_CFG gives the loop in host operation,
  // with a skip of two epochs
  host.write_ok(RegionTrackChannel + 20'(AidChan * 'h100) + 20'h00,
                (32'd7 << 24) | (32'd20 << 16) | 32'h110);
  h = aid_expect_handover(second_target, AidChan, 3000, 2);
  h.bit_sync = 1;
  h.bit_period = 20;
  h.bit_phase = 7;
  aid_write_handover(second_target, AidChan, 3000, 2, resp);
  results.check(resp == AxiOkay, $sformatf("handover with bit sync answered %0d", resp));
  aid_check_handover_start(h, second_target, AidChan);
  results.check(h.phase >= 0, "bit sync of the source gave no epoch phase");

  // a host start of the target cancels the handover in flight: the start goes ahead and
  // the handover neither starts nor refuses the target
  begin
    lgn_chan_setup cancel;
    int unsigned captures;
    cancel = aid_l5_target(cancel_target);
    cancel.carr_freq = if_word[1];
    cancel.start_index = future_index(8000);
    configure(cancel);
    capture_open[AidChan] = 1;
    capture_gen[AidChan] = generation[AidChan];
    captures = aid_captures_seen;
    aid_write_handover(cancel_target, AidChan, 3000, 0, resp);
    results.check(resp == AxiOkay, $sformatf("handover before a cancel answered %0d", resp));
    start_channel(cancel);
    wait_samples(10_000);
    capture_open[AidChan] = 0;
    results.check(aid_captures_seen - captures == 1, $sformatf(
                  "%0d captures for a cancelled handover", aid_captures_seen - captures));
    read_status(cancel_target, value);
    results.check(value[1:0] == 2 && value[7:4] == generation[cancel_target] &&
                  (value & (StatusHandoverBusy | StatusHandoverRefused)) == 0, $sformatf(
                  "target STATUS 0x%08h after a cancelled handover, expected running in generation %0d",
                  value, generation[cancel_target]));
    host.read_expect(20'h010, 0, 32'h1 << IrqHandoverRefused);
  end

  // an E1 style source of four L5 epochs on no signal, with its secondary sync flags set
  // by the host: it claims no phase lock, so its handover is refused at the capture
  begin
    lgn_code e1_data, e1_pilot;
    lgn_chan_setup e1;
    longint halted, applied;
    e1_data = lgn_memory_codes::make("e1b", 4 * AidCodeChips, 1, rng);
    e1_pilot = lgn_memory_codes::make("e1c", 4 * AidCodeChips, 1, rng);
    e1_pilot.set_secondary(25, 25'b0011100000001010110110010);
    load_code(e1_data, 'h780);
    load_code(e1_pilot, 'h790);
    load_secondary(e1_pilot, 'h7A0);
    e1 = new(e1_source);
    e1.band = 0;
    e1.code_len = 4 * AidCodeChips;
    e1.code_ratio = lgn_band_info::code_ratio(0);
    e1.code_freq = lgn_band_info::word48(lgn_band_info::chip_hz[0] / LgnSampleRate);
    e1.carr_freq = if_word[0];
    lgn_scenario::set_comp(e1.comp[0], e1_data, 'h780, 0);
    lgn_scenario::set_comp(e1.comp[1], e1_pilot, 'h790, 'h7A0);
    e1.comp[0].sec_len = 4;
    e1.comp[0].sec_base = 'h7A0;
    e1.comp[1].sec_index = 11;
    e1.start_index = future_index(3000);
    configure(e1);
    start_channel(e1);
    configure(aid_l5_target(e1_target));
    wait_index(e1.start_index + 13_000);
    watch_chan = e1_source;
    watch_cmd_cycle.delete();
    expected_cmds.push_back(correct_cmd(e1_source));
    host.write_ok(e1.base() + 20'h8C, 0);
    host.write_ok(e1.base() + 20'h88, 32'h300);
    command_landing(halted, applied);
    model_action_at(e1_source, applied - 1, 0, null, 2'b11, 0, 0);
    watch_chan = -1;
    wait_samples(13_000);
    host.read_ok(RegionTrackChannel + 20'(e1_source * 'h100) + 20'h10, value);
    results.check(!value[1], $sformatf("E1 source on no signal: LOCK_STATUS 0x%08h", value));
    h = aid_expect_handover(e1_target, e1_source, 3000, 1);
    h.epoch_length = 4;
    h.source_tracking = 0;
    aid_write_handover(e1_target, e1_source, 3000, 1, resp, 4);
    results.check(resp == AxiOkay, $sformatf("handover from an E1 source answered %0d", resp));
    while (!h.answered) @(posedge clk);
    results.check(h.refused, "model took a capture of a source that is not tracking");
    aid_check_captures(h, e1_source);
    repeat (200) @(posedge clk);
    aid_check_refused(e1_target, generation[e1_target], "source not tracking");
    defer_start[e1_target] = 0;
  end

  // the source stopped before the epoch that the capture waits for
  @(posedge clk iff (u_dut.u_core.dump_valid && u_dut.u_core.dump_ready &&
                     u_dut.u_core.dump.chan == AidChan));
  h = aid_expect_handover(late_target, AidChan, 3000, 0);
  aid_write_handover(late_target, AidChan, 3000, 0, resp);
  stop_channel(AidChan);
  results.check(resp == AxiOkay, $sformatf("handover answered %0d", resp));
  while (!h.answered) @(posedge clk);
  results.check(h.refused, "model took a capture of a stopped source");
  aid_check_captures(h, AidChan);
  repeat (200) @(posedge clk);
  aid_check_refused(late_target, generation[late_target], "source stopped in the epoch");
  defer_start[late_target] = 0;
  results.check(deferred_starts.size() == 0, $sformatf(
                "%0d starts for refused handovers", deferred_starts.size()));
  wait_samples(20_000);
  check_dump_count(AidL5Chan, 8);
endtask

task automatic run_aid_test(string name, output bit handled);
  handled = 1;
  case (name)
    "top_aid_idle": test_aid_idle();
    "top_aid_malformed": test_aid_malformed();
    "top_aid_backpressure": test_aid_backpressure();
    "top_aid_reset": test_aid_reset();
    "top_aid_boost": test_aid_boost();
    "top_aid_toggle": test_aid_toggle();
    "top_handover": test_handover();
    "top_handover_refused": test_handover_refused();
    default: handled = 0;
  endcase
endtask
