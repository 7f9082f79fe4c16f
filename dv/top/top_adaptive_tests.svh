// Adaptive-operation tests, included in tb_top

// Scenario
localparam int AdaptCaChan = 5;
localparam int AdaptE1Chan = 40;
localparam int AdaptCaChips = 1023;
localparam int AdaptE1Chips = 1023;
localparam int AdaptE1DataBase = 'h600;
localparam int AdaptE1PilotBase = 'h620;
localparam int AdaptE1SecBase = 'h640;
localparam real AdaptCn0 = 45.0;
localparam real AdaptCaDoppler = 1200.0;
localparam real AdaptE1Doppler = -2300.0;
localparam real AdaptRamp = 20.0;
localparam real AdaptStartError = 15.0;
localparam int AdaptEpochs = 190;
localparam int AdaptPullInMs = 75;
localparam int AdaptHoldMs = 30;
// SETTLE_SCALE with k_pull and k_hold at 0 and the time-out factors at reset
localparam logic [31:0] AdaptSettleScale = 32'h0420_0000;
// PLD_CFG with the filter shift at reset and NL of 4 intervals
localparam logic [31:0] AdaptPldCfg = 32'h0000_0406;
// Longest FLL half of pull-in and fallback sets (GAIN_FALLBACK_HALF at reset), in ms
localparam int AdaptFallbackHalfMs = 10;
// Shortest FLL half of their search (GAIN_FALLBACK_MIN at reset), in ms
localparam int AdaptFallbackMinMs = 2;
// Longest entry interval, in ms
localparam int AdaptEntryMaxMs = 20;
localparam int AdaptPullInBw = 10;
localparam real AdaptDllBn = 2.0;
localparam int AdaptSettleMs = 16;
localparam int AdaptLeakShift = 7;
localparam int AdaptCn0From = 64;
// GAIN_CTRL at its reset value but for the enable
localparam logic [31:0] AdaptGainCtrl = 32'h8200_2001;
localparam logic [24:0] AdaptE1Secondary = 25'b0011100000001010110110010;
localparam int unsigned AdaptRingSize = 32'h8000;

// Pass bounds
localparam real AdaptCn0Bound = 1.0;
localparam real AdaptCycleBound = 0.125;
// 300 Hz on the 2,956-sample epoch of top_closed_loop, in cycles per epoch
localparam real AdaptFreqBoundCycles = 300.0 * 2956.0 / LgnSampleRate;

typedef struct {
  int chan;
  int comp;
  int period;
  int epoch_code;
  int pullin_ms;
  int hold_ms;
  int in_state;
  real epoch_len;
  longint start;
  longint first_raw;
  real phase0;
  real freq0;
  real rate;
  real cn0;
  int records;
  int mode_prev;
  int t_prev;
  int t_wait;
  int modes_seen;
  bit offset_set;
  real cycle_offset;
} adapt_run_t;

// C/N0 that the lock unit should read for a component of amplitude `amplitude` and
// power share `share`, in its own epoch units. The quantizer adds 1/12 LSB^2 per rail.
function automatic real adapt_model_cn0(real amplitude, real share, real epoch_len,
                                        int epoch_code);
  real noise, snr;
  noise = (NoiseSigma * QuantScale) ** 2 + 1.0 / 12.0;
  snr = (amplitude * QuantScale) ** 2 * share * epoch_len / (2.0 * noise);
  return 10.0 * $log10(snr) + 30.0 - 10.0 * $log10(real'(1 << epoch_code));
endfunction

// C/N0 tolerance after `epochs` epochs: the 1 dB target, or three times the meter's own
// spread where that is wider. The noise sum over n epochs has a relative spread of
// 1/sqrt(n), which is 4.34/sqrt(n) dB, and the signal sum adds little at 45 dB-Hz.
function automatic real adapt_cn0_bound(real epochs);
  real spread;
  spread = 3.0 * 10.0 / $ln(10.0) / $sqrt(epochs);
  return (spread > AdaptCn0Bound) ? spread : AdaptCn0Bound;
endfunction

// Signal C/N0 whose tracked component reads `cn0` at the lock unit, before quantization
function automatic real adapt_signal_cn0(real cn0, real share, real epoch_len, int epoch_code);
  real epoch_seconds;
  epoch_seconds = epoch_len / LgnSampleRate;
  return cn0 + 10.0 * $log10(1.0e-3 * real'(1 << epoch_code) / epoch_seconds) -
      10.0 * $log10(share);
endfunction

function automatic real adapt_true_phase(adapt_run_t run, longint n);
  real j;
  j = real'(n + index_offset - run.first_raw);
  return run.phase0 + run.freq0 * j + 0.5 * run.rate * j * (j - 1.0);
endfunction

function automatic real adapt_true_freq(adapt_run_t run, longint n);
  return run.freq0 + run.rate * real'(n + index_offset - run.first_raw);
endfunction

function automatic void adapt_truth(ref adapt_run_t run, input lgn_signal s);
  run.first_raw = front_end.count;
  run.phase0 = s.carrier_phase;
  run.freq0 = s.carrier_cps;
  run.rate = s.carrier_rate;
  run.records = 0;
  run.mode_prev = 0;
  run.t_prev = 1;
  run.t_wait = 1;
  run.in_state = 0;
  run.modes_seen = 0;
  run.offset_set = 0;
  run.cycle_offset = 0.0;
endfunction

// T fitted to the tracked component's period. A data component (comp 0) with
// one-epoch symbols runs one epoch.
function automatic bit adapt_t_fits(int t, int period, int comp);
  if (period < 2) return t == 1 || (comp != 0 && t >= 1 && t <= 200);
  return t >= 1 && t <= 200 && (t % period == 0 || period % t == 0);
endfunction

function automatic int adapt_fit_t(int request, int period, int comp);
  if (period < 2) return (comp != 0) ? request : 1;
  if (request >= period) return period * (request / period);
  for (int d = request; d > 1; d--) if (period % d == 0) return d;
  return 1;
endfunction

// T that a mode may run: one epoch before sync, the pull-in T of an FLL half of the search
// after it, an entry T of at most 20 ms, and any fitted T in Adaptive
function automatic bit adapt_t_legal(adapt_run_t run, int mode, int t, bit synced);
  int epoch_ms;
  epoch_ms = 1 << run.epoch_code;
  if (t == 1) return 1;
  if (!synced || !adapt_t_fits(t, run.period, run.comp)) return 0;
  case (mode)
    lgn_track_pkg::ChanModePullIn: begin
      for (int half = AdaptFallbackMinMs; half < AdaptFallbackHalfMs; half *= 2)
        if (t == adapt_fit_t(2 * half / epoch_ms, run.period, run.comp)) return 1;
      return t == adapt_fit_t(2 * AdaptFallbackHalfMs / epoch_ms, run.period, run.comp);
    end
    lgn_track_pkg::ChanModePllStart: return t * epoch_ms <= AdaptEntryMaxMs;
    lgn_track_pkg::ChanModeAdaptive: return 1;
    default: return 0;
  endcase
endfunction

// Adaptive operation, lock unit epoch and gain unit epoch of one channel
task automatic adapt_channel_regs(adapt_run_t run, int bit_period);
  host.write_ok(RegionTrackChannel + 20'(run.chan * 'h100) + 20'h00,
                {11'd0, 5'(bit_period), 3'd0, 1'b1, 11'd0, 1'(run.comp)});
  host.write_ok(RegionLockChannel + 20'(run.chan * 'h100) + 20'h00, 32'(run.epoch_code));
  host.write_ok(RegionGainChannel + 20'(run.chan * 'h100) + 20'h00,
                {20'd0, 4'(1 << run.epoch_code), 8'd0});
endtask

// One measurement record of the channel: NCO words against the model, the lock status
// word against the mode machine's rules, and once in Adaptive the carrier against the signal
function automatic void adapt_check_record(ref adapt_run_t run, input longint unsigned slot);
  logic [63:0] word[16];
  logic [31:0] lock;
  lgn_chan_state_t state;
  logic [63:0] expected[6];
  longint n, since;
  int mode;
  bit found, ok, settled;
  real pullin_samples, cn0;

  for (int w = 0; w < 16; w++) word[w] = ring_word(slot, w);
  n = longint'(word[1]);
  lock = word[0][63:32];
  since = n - run.start;

  // NCO state against the model
  found = 0;
  foreach (models[run.chan].history[h])
  if (models[run.chan].history[h].index == n) begin
    state = models[run.chan].history[h];
    found = 1;
  end
  results.check(found, $sformatf("chan %0d record of sample %0d has no model state", run.chan, n));
  if (!found) return;
  expected[0] = {
    32'd0,
    3'd0,
    5'(models[run.chan].setup.very_early),
    4'd0,
    models[run.chan].gen,
    2'd0,
    6'(run.chan),
    8'h01
  };
  expected[1] = 64'(state.index);
  expected[2] = {32'(state.code_pos >> 16), 2'd0, 14'(state.code_pos >> 48), 16'(state.epoch_ve)};
  expected[3] = {16'd0, 48'(state.theta)};
  expected[4] = 64'(longint'(state.cycles));
  expected[5] = 64'(state.freq);
  ok = word[0][31:0] == expected[0][31:0];
  for (int w = 1; w < 6; w++) ok &= word[w] == expected[w];
  for (int w = 6; w < 16; w++) ok &= word[w] == 0;
  results.check(ok, $sformatf("chan %0d record of sample %0d against the model", run.chan, n));
  if (!ok)
    for (int w = 0; w < 6; w++)
    $display("  word %0d seen 0x%016h want 0x%016h", w, word[w], expected[w]);

  // mode sequence
  mode = int'(lock[18:16]);
  pullin_samples = real'(run.pullin_ms >> run.epoch_code) * run.epoch_len;
  $display(
      "chan %0d record %0d: sample %0d (epoch %0.1f), lock status 0x%08h, mode %0d, phase error %0.1f deg, frequency error %0.1f Hz",
      run.chan, run.records, n, real'(since) / run.epoch_len, lock, mode,
      360.0 * half_cycle_error(
          adapt_true_phase(run, n) - nco_phase(int'(word[4]), longint'(word[3][47:0]))),
      word_hz(longint'(word[5])) - adapt_true_freq(run, n) * LgnSampleRate);
  if (run.records == 0)
    results.check(mode == lgn_track_pkg::ChanModePullIn, $sformatf(
                  "chan %0d first record in mode %0d, expected PullIn", run.chan, mode));
  results.check(mode inside {lgn_track_pkg::ChanModePullIn, lgn_track_pkg::ChanModePllStart, lgn_track_pkg::ChanModeAdaptive}, $sformatf(
                "chan %0d sample %0d: mode %0d outside PullIn, PllStart, Adaptive", run.chan, n, mode));
  results.check(mode >= run.mode_prev, $sformatf(
                "chan %0d sample %0d: mode %0d after %0d", run.chan, n, mode, run.mode_prev));
  if (real'(since) < pullin_samples)
    results.check(mode == lgn_track_pkg::ChanModePullIn, $sformatf(
                  "chan %0d left PullIn before C/N0 was valid for PULLIN_TIME (sample %0d, mode %0d)",
                  run.chan, n, mode));
  if (mode == lgn_track_pkg::ChanModeAdaptive)
    results.check(real'(since) >= pullin_samples + real'(run.hold_ms >> run.epoch_code) * run.epoch_len, $sformatf(
                  "chan %0d in Adaptive %0.1f epochs after its start, before PULLIN_TIME and START_HOLD",
                  run.chan, real'(since) / run.epoch_len));

  // Status bits of the active set, once the set of the state has had time to land. A new set
  // starts at the end of the interval in flight, so the wait covers the T left behind.
  if (mode == run.mode_prev) begin
    run.in_state++;
  end else begin
    run.in_state = 0;
    // Once synchronized, a new set starts only after the last epoch of a period
    run.t_wait = (run.period > run.t_prev) ? run.period : run.t_prev;
  end
  settled = run.in_state >= 2 + int'($ceil(real'(run.t_wait) * run.epoch_len / real'(MeasPeriod)));
  if (settled) begin
    int t;
    bit synced;
    t = int'(lock[15:8]);
    synced = run.comp ? lock[4] : lock[3];
    results.check(lock[0] && lock[7] == 1'(run.comp) && lock[6:5] == ((mode == lgn_track_pkg::ChanModePullIn) ? 0 : 1) &&
                  lock[23:19] == 0 && adapt_t_legal(run, mode, t, synced), $sformatf(
                  "chan %0d sample %0d: lock status 0x%08h does not fit mode %0d",
                  run.chan, n, lock, mode));
  end
  run.t_prev = int'(lock[15:8]);
  if (mode == lgn_track_pkg::ChanModeAdaptive)
    results.check(lock[1] && !lock[2], $sformatf(
                  "chan %0d sample %0d: Adaptive without phase lock or with false lock (0x%08h)",
                  run.chan, n, lock));

  // C/N0 once the meter has summed AdaptCn0From epochs; the status word has quarter-dB steps
  if (real'(since) >= real'(AdaptCn0From) * run.epoch_len) begin
    real bound;
    cn0 = real'(lock[31:24]) / 4.0;
    bound = adapt_cn0_bound(real'(since) / run.epoch_len) + 0.25;
    $display("chan %0d sample %0d: C/N0 %0.2f dB-Hz, model %0.2f dB-Hz, bound %0.2f dB", run.chan, n,
             cn0, run.cn0, bound);
    results.check(magnitude(cn0 - run.cn0) <= bound, $sformatf(
                  "chan %0d sample %0d: C/N0 %0.2f dB-Hz in the lock status, model %0.2f dB-Hz",
                  run.chan, n, cn0, run.cn0));
  end

  // carrier count and frequency against the signal under phase lock in Adaptive
  if (mode == lgn_track_pkg::ChanModeAdaptive && lock[1]) begin
    real offset, freq_error, freq_bound;
    offset = adapt_true_phase(run, n) - nco_phase(int'(word[4]), longint'(word[3][47:0]));
    freq_error = word_hz(longint'(word[5])) - adapt_true_freq(run, n) * LgnSampleRate;
    freq_bound = AdaptFreqBoundCycles / run.epoch_len * LgnSampleRate;
    if (!run.offset_set) begin
      run.cycle_offset = offset;
      run.offset_set = 1;
    end
    $display("chan %0d sample %0d: carrier %0.4f cycles from its first Adaptive value, frequency error %0.1f Hz",
             run.chan, n, offset - run.cycle_offset, freq_error);
    results.check(magnitude(offset - run.cycle_offset) < AdaptCycleBound, $sformatf(
                  "chan %0d sample %0d: carrier count off the signal by %0.4f cycles",
                  run.chan, n, offset - run.cycle_offset));
    results.check(magnitude(freq_error) < freq_bound, $sformatf(
                  "chan %0d sample %0d: frequency off the signal by %0.1f Hz, the bound is %0.0f Hz",
                  run.chan, n, freq_error, freq_bound));
  end

  run.modes_seen |= 1 << mode;
  run.mode_prev = mode;
  run.records++;
endfunction

// Records written so far, each checked against its own channel
task automatic adapt_read_records(ref adapt_run_t ca, ref adapt_run_t e1);
  logic [31:0] write_ptr;
  host.read_ok(RegionMeasDma + 20'h034, write_ptr);
  while (reader.read_ptr != write_ptr) begin
    logic [63:0] first;
    first = ring_word(reader.read_ptr, 0);
    if (first[7:0] != 8'h01)
      results.fail($sformatf("record at slot 0x%0h has kind 0x%02h", reader.read_ptr, first[7:0]));
    else if (first[13:8] == 6'(ca.chan)) adapt_check_record(ca, reader.read_ptr);
    else if (first[13:8] == 6'(e1.chan)) adapt_check_record(e1, reader.read_ptr);
    else results.fail($sformatf("record at slot 0x%0h of chan %0d", reader.read_ptr, first[13:8]));
    reader.meas_records++;
    reader.read_ptr = (reader.read_ptr + 128) % AdaptRingSize;
  end
  host.write_ok(RegionMeasDma + 20'h038, 32'(reader.read_ptr));
endtask

// End of a run: the mode sequence as a whole, LOCK_STATE and LOCK_EVENTS
task automatic adapt_finish_run(ref adapt_run_t run, input longint last_index, input longint first_meas);
  logic [31:0] value;
  real cn0;
  int unsigned expected_records;
  expected_records = int'((last_index - first_meas) / MeasPeriod);
  results.check(run.records >= int'(expected_records), $sformatf(
                "chan %0d: %0d measurement records, expected at least %0d", run.chan, run.records,
                expected_records));
  results.check(run.modes_seen == ((1 << lgn_track_pkg::ChanModePullIn) | (1 << lgn_track_pkg::ChanModePllStart) |
                                   (1 << lgn_track_pkg::ChanModeAdaptive)) && run.mode_prev == lgn_track_pkg::ChanModeAdaptive,
                $sformatf("chan %0d: modes seen 0b%06b, last %0d; expected PullIn, PllStart, Adaptive",
                          run.chan, run.modes_seen, run.mode_prev));
  results.check(run.offset_set, $sformatf("chan %0d: no record under phase lock in Adaptive", run.chan));

  host.read_ok(RegionLockChannel + 20'(run.chan * 'h100) + 20'h04, value);
  cn0 = real'(value[9:0]) / 16.0;
  $display("chan %0d: LOCK_STATE 0x%08h, C/N0 %0.3f dB-Hz, model %0.3f dB-Hz", run.chan, value, cn0,
           run.cn0);
  results.check(value[31] && value[22:20] == lgn_track_pkg::ChanModeAdaptive && value[16] && !value[17] && value[10],
                $sformatf("chan %0d: LOCK_STATE 0x%08h, expected running, Adaptive, phase lock, C/N0 valid",
                          run.chan, value));
  results.check(magnitude(cn0 - run.cn0) <= adapt_cn0_bound(real'(last_index - run.start) / run.epoch_len),
                $sformatf("chan %0d: C/N0 %0.3f dB-Hz, model %0.3f dB-Hz, tolerance %0.2f dB", run.chan,
                          cn0, run.cn0, adapt_cn0_bound(real'(last_index - run.start) / run.epoch_len)));
  host.read_expect(RegionLockChannel + 20'(run.chan * 'h100) + 20'h0C, 32'h40, 32'hC0);
  check_dump_count(run.chan, int'(real'(last_index - run.start) / run.epoch_len) - 5);
endtask

// A C/A style channel and an E1 style channel, both started in adaptive operation with
// the gain and lock units on and left to go through PullIn and PllStart to Adaptive.
// The gain unit designs its loops for epochs of whole milliseconds at 48 MHz, so the
// codes here have their full length.
task automatic test_adaptive_modes();
  lgn_code code, data, pilot;
  lgn_signal ca_signal, e1_signal;
  lgn_chan_setup ca_setup, e1_setup;
  adapt_run_t ca, e1;
  longint start, meas_first, last_index;
  real ts, dll;

  bring_up();
  expect_updates = 1;
  ts = 1.0 / LgnSampleRate;

  // C/A signal with data bits
  ca.chan = AdaptCaChan;
  ca.comp = 0;
  ca.period = 20;
  ca.epoch_code = 0;
  ca.epoch_len = epoch_samples(0, AdaptCaChips);
  code = lgn_ca_codes::make(5, AdaptCaChips);
  ca_signal = add_signal("g05", 0, code, null, AdaptCaDoppler, 0.0,
                         adapt_signal_cn0(AdaptCn0, 1.0, ca.epoch_len, ca.epoch_code));
  ca_signal.carrier_rate = AdaptRamp / (LgnSampleRate * LgnSampleRate);
  ca_signal.bit_epochs = 20;
  ca_signal.data_bits = new[50];
  foreach (ca_signal.data_bits[k]) ca_signal.data_bits[k] = rng.coin(0.5);

  // E1 style signal, tracked on the pilot. The data code is the pilot code times
  // +1, -1, ... so that the two components cancel over each half epoch.
  e1.chan = AdaptE1Chan;
  e1.comp = 1;
  e1.period = 25;
  e1.epoch_code = 0;
  e1.epoch_len = epoch_samples(0, AdaptE1Chips);
  pilot = lgn_memory_codes::make("e1c", AdaptE1Chips, 1, rng);
  data = lgn_memory_codes::make("e1b", AdaptE1Chips, 1, rng);
  foreach (data.chips[k]) data.chips[k] = pilot.chips[k] ^ k[0];
  pilot.set_secondary(25, 32'(AdaptE1Secondary));
  load_code(data, AdaptE1DataBase);
  load_code(pilot, AdaptE1PilotBase);
  load_secondary(pilot, AdaptE1SecBase);
  e1_signal = add_signal("e11", 0, data, pilot, AdaptE1Doppler, 0.0,
                         adapt_signal_cn0(AdaptCn0, 0.5, e1.epoch_len, e1.epoch_code));
  e1_signal.carrier_rate = -AdaptRamp / (LgnSampleRate * LgnSampleRate);
  e1_signal.bit_epochs = 1;
  e1_signal.data_bits = new[250];
  foreach (e1_signal.data_bits[k]) e1_signal.data_bits[k] = rng.coin(0.5);

  adapt_truth(ca, ca_signal);
  adapt_truth(e1, e1_signal);
  ca.cn0 = adapt_model_cn0(ca_signal.amplitude, 1.0, ca.epoch_len, ca.epoch_code);
  e1.cn0 = adapt_model_cn0(e1_signal.amplitude, 0.5, e1.epoch_len, e1.epoch_code);
  start = future_index(6000);
  ca.start = start;
  e1.start = start + 500;
  place_signal(ca_signal, ca.start, 0.0);
  place_signal(e1_signal, e1.start, 0.0);

  // ring and timebase, one measurement every millisecond
  setup_ring(AdaptRingSize);
  meas_first = start + 1000;
  foreach (models[c]) begin
    models[c].history_from = meas_first;
    models[c].history_to = meas_first + longint'(AdaptEpochs + 40) * MeasPeriod;
    models[c].history_stride = MeasPeriod;
  end
  host.write_ok(RegionMeasDma + 20'h004, MeasPeriod);
  host.write_ok(RegionMeasDma + 20'h008, 32'(meas_first));
  host.write_ok(RegionMeasDma + 20'h00C, 32'(meas_first >> 32));

  // Gain unit at its reset GAIN_CTRL, and the lock unit with short fixed waits. With k_pull
  // and k_hold at 0 the waits are PULLIN_TIME and START_HOLD, because the pull-in FLL's own
  // settling time (about 290 ms at 45 dB-Hz on 1 ms epochs) would not fit the run. The E1
  // channel runs T = 5 in PllStart after its secondary sync, where 16 intervals before a
  // claim would take 80 ms, so NL is 4.
  dll = 2.0 * (4.0 * AdaptDllBn) * 0.5 * ts;
  host.write_ok(RegionGain + 20'h020, 32'(AdaptPullInBw * 256));
  host.write_ok(RegionGain + 20'h028, gain_word(dll));
  host.write_ok(RegionGain + 20'h000, AdaptGainCtrl);
  host.write_ok(RegionLock + 20'h04, {4'd0, 12'(AdaptSettleMs), 12'd0, 4'(AdaptLeakShift)});
  host.write_ok(RegionLock + 20'h2C, 32'(AdaptPullInMs));
  host.write_ok(RegionLock + 20'h3C, 32'(AdaptHoldMs));
  host.write_ok(RegionLock + 20'h44, AdaptSettleScale);
  host.write_ok(RegionLock + 20'h10, AdaptPldCfg);
  // The FLL time counts only once C/N0 is valid, because the pull-in set runs no loop before
  ca.pullin_ms = AdaptSettleMs + AdaptPullInMs;
  e1.pullin_ms = AdaptSettleMs + AdaptPullInMs;
  ca.hold_ms = AdaptHoldMs;
  e1.hold_ms = AdaptHoldMs;

  // channels, each started off the signal's carrier
  ca_setup = follow(ca_signal, ca.chan, ca.start);
  ca_setup.carr_freq += lgn_band_info::word48(AdaptStartError / LgnSampleRate);
  lgn_scenario::set_comp(ca_setup.comp[0], code, 0, 0);
  ca_setup.compute_start_states();
  configure(ca_setup);
  adapt_channel_regs(ca, 20);
  e1_setup = follow(e1_signal, e1.chan, e1.start);
  e1_setup.carr_freq -= lgn_band_info::word48(AdaptStartError / LgnSampleRate);
  lgn_scenario::set_comp(e1_setup.comp[0], data, AdaptE1DataBase, 0);
  lgn_scenario::set_comp(e1_setup.comp[1], pilot, AdaptE1PilotBase, AdaptE1SecBase);
  e1_setup.comp[1].sec_index = 0;
  configure(e1_setup);
  adapt_channel_regs(e1, 1);
  start_channel(ca_setup);
  start_channel(e1_setup);
  host.write_ok(RegionMeasDma + 20'h000, 32'h1);
  results.check(raw_count - index_offset < ca.start, "channels were started after their start index");

  // records as they come, so that the ring never fills
  while (raw_count - index_offset < start + longint'(AdaptEpochs * ca.epoch_len)) begin
    wait_samples(16 * MeasPeriod);
    adapt_read_records(ca, e1);
  end
  last_index = raw_count - index_offset;
  adapt_read_records(ca, e1);
  adapt_finish_run(ca, last_index, meas_first);
  adapt_finish_run(e1, last_index, meas_first);

  // every update in time
  host.read_expect(20'h048, 0, 32'hFFFF);
  results.check(update_latency_max > 0 && update_latency_max < LoopOnTimeCycles, $sformatf(
                "an update came %0d cycles after its epoch, %0d leave it in time",
                update_latency_max, LoopOnTimeCycles));
  host.read_expect(RegionMeasDma + 20'h040, 0);
  host.read_expect(RegionMeasDma + 20'h044, 0);
endtask

task automatic run_adaptive_test(string name, output bit handled);
  handled = 1;
  case (name)
    "top_adaptive_modes": fork test_adaptive_modes(); join
    default: handled = 0;
  endcase
endtask
