// Top-level tests of the notch filters, included in tb_top

localparam int NotchEpochs = 400;
localparam real NotchToneAmplitude = 1.5;
localparam real NotchSweepHz = 100.0e3;
localparam logic [19:0] NotchCtrlL1 = RegionInputCond + 20'h100;

// Tracked channel with a CW tone swept across its carrier once it holds phase lock. With
// the filters on the loop must hold lock through the sweep. With them off the tone pulls
// the carrier off the signal, and the lock unit must report the slip and the loss of lock
// in LOCK_EVENTS and in the lock status word of the measurement records.
task automatic test_notch_sweep(bit notch_on);
  lgn_code code;
  lgn_signal s;
  lgn_chan_setup setup;
  lgn_cw_tone tone;
  longint start, meas_first, handover, locked_from, sweep_from, sweep_to, last_index;
  real epoch_len, ti, ts, w0, fll_pull, fll_assist, dll, carrier_cps, sweep_seconds;
  real phase_sum, phase_max, quad_sum, inphase_sum, cycle_offset;
  int unsigned phase_count, quad_count, record_count, unlocked_records;
  logic [31:0] value, write_ptr;
  bit offset_set;
  real count_departure;

  bring_up();
  expect_updates = 1;
  epoch_len = epoch_samples(0, LoopCodeChips);
  ti = epoch_len / LgnSampleRate;
  ts = 1.0 / LgnSampleRate;

  code = lgn_ca_codes::make(5, LoopCodeChips);
  s = add_signal("g05", 0, code, null, LoopDoppler, 0.0, LoopCn0);
  s.bit_epochs = 20;
  s.data_bits = new[50];
  foreach (s.data_bits[k]) s.data_bits[k] = rng.coin(0.5);
  loop_first_raw = front_end.count;
  loop_phase0 = s.carrier_phase;
  loop_freq0 = s.carrier_cps;
  loop_rate = 0.0;
  carrier_cps = s.carrier_cps;
  start = future_index(3000);
  place_signal(s, start, 0.0);

  setup_ring(32'h1000);
  meas_first = start + 1000;
  models[LoopChan].history_from = meas_first;
  models[LoopChan].history_to = meas_first + 64 * MeasPeriod;
  models[LoopChan].history_stride = MeasPeriod;
  host.write_ok(RegionMeasDma + 20'h004, MeasPeriod);
  host.write_ok(RegionMeasDma + 20'h008, 32'(meas_first));
  host.write_ok(RegionMeasDma + 20'h00C, 32'(meas_first >> 32));

  // FLL pull-in, then the FLL-assisted PLL, with the gains of the closed-loop test
  fll_pull = 4.0 * LoopPullInBw * ti * ts / (ti / 2.0);
  dll = 2.0 * (4.0 * LoopDllBn) * 0.5 * ts;
  setup = follow(s, LoopChan, start);
  setup.carr_freq += lgn_band_info::word48(LoopStartError / LgnSampleRate);
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  configure(setup);
  load_gain_set(LoopChan, 32'h0101_1001, 0.0, 0.0, 0.0, fll_pull, 0.0, dll,
                generation[LoopChan] + 1);
  loop_watch = 1;
  start_channel(setup);
  host.write_ok(RegionMeasDma + 20'h000, 32'h1);
  wait_index(start + longint'(LoopPullInEpochs * epoch_len));
  w0 = LoopPllBn / 0.7845;
  fll_assist = 4.0 * LoopAssistBw * ti * ts / (ti / 2.0);
  host.write_ok(RegionTrackChannel + 20'(LoopChan * 'h100) + 20'h00, 32'h10);
  load_gain_set(LoopChan, 32'h0101_3101, 2.4 * w0 * ts, 1.1 * w0 * w0 * ti * ts,
                w0 * w0 * w0 * ti * ts * ts, fll_assist, 0.0, dll, generation[LoopChan]);
  handover = raw_count - index_offset;
  locked_from = handover + longint'(LoopSettleEpochs * epoch_len);
  wait_index(locked_from);

  // phase lock claimed before the tone, and the lock events from here on
  host.read_ok(RegionLockChannel + 20'(LoopChan * 'h100) + 20'h04, value);
  results.check(value[16] && !value[17], $sformatf(
                "LOCK_STATE 0x%08h before the sweep, expected phase lock and no false lock", value));
  host.write_ok(RegionLockChannel + 20'(LoopChan * 'h100) + 20'h0C, 32'h1FF);

  // filter on, then the tone from 100 kHz below the carrier to 100 kHz above it
  host.write_ok(20'h014, 32'h1 << IrqNotch);
  if (notch_on) begin
    host.write_ok(NotchCtrlL1, 32'h0000_8661);
    header_only_from[LoopChan] = raw_count - index_offset - ModelLag;
    header_only_to[LoopChan] = longint'(1) << 62;
  end
  sweep_from = raw_count - index_offset;
  sweep_to = start + longint'(NotchEpochs * epoch_len) - longint'(8.0 * epoch_len);
  sweep_seconds = real'(sweep_to - sweep_from) / LgnSampleRate;
  tone = new();
  tone.amplitude = NotchToneAmplitude;
  tone.phase = 0.0;
  tone.sweep(carrier_cps - NotchSweepHz / LgnSampleRate, carrier_cps + NotchSweepHz / LgnSampleRate,
             2.0 * NotchSweepHz / sweep_seconds);
  front_end.band[0].tones.push_back(tone);
  $display("tone swept over %0.0f kHz at %0.2f MHz/s, filters %s", 2.0e-3 * NotchSweepHz,
           2.0e-6 * NotchSweepHz / sweep_seconds, notch_on ? "on" : "off");

  // carrier phase against the signal through the sweep
  phase_sum = 0.0;
  phase_max = 0.0;
  phase_count = 0;
  while (raw_count - index_offset < start + longint'(NotchEpochs * epoch_len)) begin
    longint n;
    real error;
    wait_samples(LoopPhaseStride);
    n = model_count - index_offset;
    if (n < sweep_from) continue;
    error = 360.0 * half_cycle_error(
        true_phase(n) - nco_phase(models[LoopChan].cycles, models[LoopChan].theta));
    phase_sum += error * error;
    if (magnitude(error) > phase_max) phase_max = magnitude(error);
    phase_count++;
    if (notch_on && n > sweep_from + 20000 && n < sweep_to && phase_count % 40 == 0) begin
      host.read_ok(NotchCtrlL1 + 20'h08, value);
      results.check(value[0], $sformatf("notch filter unlocked at sample %0d of the sweep", n));
    end
  end
  last_index = raw_count - index_offset;
  $display("sweep: phase error rms %0.2f deg, largest %0.2f deg over %0d samples",
           $sqrt(phase_sum / real'(phase_count)), phase_max, phase_count);
  results.check(phase_count > 500, $sformatf("%0d phase samples", phase_count));
  if (notch_on) begin
    results.check($sqrt(phase_sum / real'(phase_count)) < LoopPhaseRmsBound, $sformatf(
                  "rms phase error %0.2f deg in the sweep", $sqrt(phase_sum / real'(phase_count))));
    results.check(phase_max < LoopPhaseMaxBound, $sformatf(
                  "phase error reached %0.2f deg in the sweep", phase_max));
  end

  quad_sum = 0.0;
  inphase_sum = 0.0;
  quad_count = 0;
  foreach (loop_prompt_index[k])
  if (loop_prompt_index[k] >= sweep_from) begin
    quad_sum += magnitude(loop_prompt_q[k]);
    inphase_sum += magnitude(loop_prompt_i[k]);
    quad_count++;
  end
  $display("sweep: sum |Q| / sum |I| of the prompt %0.3f over %0d dumps", quad_sum / inphase_sum,
           quad_count);
  if (notch_on)
    results.check(quad_count > 100 && quad_sum < LoopQuadratureBound * inphase_sum, $sformatf(
                  "prompt |Q| / |I| %0.3f over %0d dumps in the sweep", quad_sum / inphase_sum,
                  quad_count));

  // notch state and interrupt
  if (notch_on) begin
    host.read_expect(20'h010, 32'h1 << IrqNotch, 32'h1 << IrqNotch);
    host.read_expect(NotchCtrlL1 + 20'h08, 32'h2, 32'h2);
  end else host.read_expect(20'h010, 0, 32'h1 << IrqNotch);

  // measurement records: carrier count and frequency against the signal, and the lock
  // status word. In host operation the mode machine stays Idle.
  host.read_ok(RegionMeasDma + 20'h034, write_ptr);
  offset_set = 0;
  cycle_offset = 0.0;
  count_departure = 0.0;
  record_count = 0;
  unlocked_records = 0;
  while (reader.read_ptr != write_ptr) begin
    logic [63:0] word[6];
    logic [31:0] lock;
    longint n;
    for (int w = 0; w < 6; w++) word[w] = ring_word(reader.read_ptr, w);
    n = longint'(word[1]);
    lock = word[0][63:32];
    if (word[0][7:0] == 8'h01 && n >= locked_from) begin
      real offset, freq_error;
      offset = true_phase(n) - nco_phase(int'(word[4]), longint'(word[3][47:0]));
      freq_error = word_hz(longint'(word[5])) - true_freq(n) * LgnSampleRate;
      if (!offset_set) begin
        cycle_offset = offset;
        offset_set   = 1;
      end
      if (magnitude(offset - cycle_offset) > count_departure)
        count_departure = magnitude(offset - cycle_offset);
      $display("measurement %0d: carrier %0.4f cycles from its first locked value, error %0.1f Hz, lock status 0x%08h",
               n, offset - cycle_offset, freq_error, lock);
      if (notch_on) begin
        results.check(magnitude(offset - cycle_offset) < LoopCycleBound, $sformatf(
                      "measurement %0d: carrier count off the signal by %0.4f cycles", n,
                      offset - cycle_offset));
        results.check(magnitude(freq_error) < LoopRecordFreqBound, $sformatf(
                      "measurement %0d: frequency off the signal by %0.1f Hz", n, freq_error));
      end else if (n < sweep_from)
        results.check(lock[1], $sformatf(
                      "measurement %0d before the sweep: no phase lock in 0x%08h", n, lock));
      else if (!lock[1]) unlocked_records++;
      results.check(lock[18:16] == lgn_track_pkg::ChanModeIdle, $sformatf(
                    "measurement %0d: mode %0d in host operation", n, lock[18:16]));
      record_count++;
    end
    reader.read_ptr = (reader.read_ptr + 128) % 32'h1000;
  end
  host.write_ok(RegionMeasDma + 20'h038, 32'(reader.read_ptr));
  results.check(record_count >= 4, $sformatf(
                "%0d measurement records after phase lock up to sample %0d", record_count,
                last_index));

  // lock events of the sweep: none with the filters, a slip and a loss of lock without.
  // The tone must have moved the carrier count off the signal for the second to apply.
  host.read_ok(RegionLockChannel + 20'(LoopChan * 'h100) + 20'h0C, value);
  $display("sweep: LOCK_EVENTS 0x%03h, carrier count moved by up to %0.4f cycles, %0d records without phase lock",
           value[8:0], count_departure, unlocked_records);
  if (notch_on)
    results.check(value[3:1] == 0, $sformatf("LOCK_EVENTS 0x%03h: lock lost, false lock or slip in the sweep",
                                             value[8:0]));
  else begin
    results.check(count_departure >= 0.5, $sformatf(
                  "the carrier count moved by only %0.4f cycles with the filters off", count_departure));
    results.check(value[1], $sformatf("LOCK_EVENTS 0x%03h: phase lock lost not flagged", value[8:0]));
    results.check(value[3], $sformatf("LOCK_EVENTS 0x%03h: cycle slip not flagged", value[8:0]));
    results.check(unlocked_records > 0, "no measurement record in the sweep shows phase lock lost");
  end
  host.read_expect(20'h048, 0, 32'hFFFF);
endtask

task automatic run_notch_test(string name, output bit handled);
  handled = 1;
  case (name)
    "top_notch_sweep": test_notch_sweep(1);
    "top_notch_sweep_off": test_notch_sweep(0);
    default: handled = 0;
  endcase
endtask
