// Closed-loop tests, included in tb_top

// Closed-loop scenario
localparam int LoopChan = 21;
localparam int LoopCodeChips = 63;
localparam real LoopCn0 = 58.0;
localparam real LoopDoppler = 1200.0;
localparam real LoopStartError = -80.0;
localparam real LoopRamp = 5000.0;
localparam real LoopPullInBw = 250.0;
localparam real LoopPllBn = 1000.0;
localparam real LoopAssistBw = 20.0;
localparam real LoopDllBn = 20.0;
localparam int LoopPullInEpochs = 49;
localparam int LoopEpochs = 290;
localparam int LoopSettleEpochs = 120;
localparam int LoopPhaseStride = 250;
localparam int MeasPeriod = 48000;

// Pass bounds of the closed-loop test
localparam real LoopPullInFreqBound = 750.0;
localparam real LoopFreqMeanBound = 15.0;
localparam real LoopFreqRmsBound = 120.0;
localparam real LoopPhaseRmsBound = 15.0;
localparam real LoopPhaseMaxBound = 45.0;
localparam real LoopQuadratureBound = 0.25;
localparam real LoopRecordFreqBound = 300.0;
localparam real LoopCycleBound = 0.125;
localparam longint LoopOnTimeCycles = 8 * UpdateDelaySamples;

// Carrier of the closed-loop signal from raw sample loop_first_raw on
longint loop_first_raw;
real loop_phase0;
real loop_freq0;
real loop_rate;

// Updates and dumps of the closed-loop channel
bit loop_watch;
longint loop_update_apply[$];
longint loop_update_freq[$];
real loop_prompt_i[$];
real loop_prompt_q[$];
longint loop_prompt_index[$];

always @(posedge clk) begin
  if (rst_n && loop_watch && u_dut.u_core.update_valid && u_dut.u_core.update.chan == LoopChan)
  begin
    loop_update_apply.push_back(longint'(u_dut.u_core.update.apply_index));
    loop_update_freq.push_back(longint'($signed(u_dut.u_core.update.carr_freq)));
  end
  if (rst_n && loop_watch && u_dut.u_core.dump_valid && u_dut.u_core.dump_ready &&
      u_dut.u_core.dump.chan == LoopChan && !u_dut.u_core.dump.partial) begin
    loop_prompt_i.push_back(real'(u_dut.u_core.dump.acc[TapDataP].i));
    loop_prompt_q.push_back(real'(u_dut.u_core.dump.acc[TapDataP].q));
    loop_prompt_index.push_back(longint'(u_dut.u_core.dump.index));
  end
end

// Carrier phase in cycles and frequency in cycles/sample of the signal at sample `n`
function automatic real true_phase(longint n);
  real j;
  j = real'(n + index_offset - loop_first_raw);
  return loop_phase0 + loop_freq0 * j + 0.5 * loop_rate * j * (j - 1.0);
endfunction

function automatic real true_freq(longint n);
  return loop_freq0 + loop_rate * real'(n + index_offset - loop_first_raw);
endfunction

// Phase error modulo half a cycle, because the phase discriminator is two-quadrant
function automatic real half_cycle_error(real cycles);
  return cycles - 0.5 * $floor(cycles / 0.5 + 0.5);
endfunction

function automatic real magnitude(real x);
  return (x < 0.0) ? -x : x;
endfunction

function automatic real nco_phase(int cycles, longint unsigned theta);
  return real'(cycles) + real'(theta) / 281474976710656.0;
endfunction

function automatic real word_hz(longint word);
  return real'(word) / 281474976710656.0 * LgnSampleRate;
endfunction

// Staging set and GAIN_LOAD of one channel
task automatic load_gain_set(int c, logic [31:0] cfg, real gc, real gf, real gr, real hf, real hr,
                             real dp, gen_t gen);
  host.write_ok(RegionTrackGlobal + 20'h000, cfg);
  host.write_ok(RegionTrackGlobal + 20'h004, (gc > 0.0) ? gain_word(gc) : 0);
  host.write_ok(RegionTrackGlobal + 20'h008, (gf > 0.0) ? gain_word(gf) : 0);
  host.write_ok(RegionTrackGlobal + 20'h00C, (gr > 0.0) ? gain_word(gr) : 0);
  host.write_ok(RegionTrackGlobal + 20'h010, (hf > 0.0) ? gain_word(hf) : 0);
  host.write_ok(RegionTrackGlobal + 20'h014, (hr > 0.0) ? gain_word(hr) : 0);
  host.write_ok(RegionTrackGlobal + 20'h018, (dp > 0.0) ? gain_word(dp) : 0);
  host.write_ok(RegionTrackGlobal + 20'h01C, 0);
  host.write_ok(RegionTrackChannel + 20'(c * 'h100) + 20'h04, 32'(gen));
endtask

// One measurement record of the closed-loop channel against the model state, and its
// carrier against the signal. A negative lock_word accepts either mode in the lock status.
function automatic void check_loop_meas_record(longint unsigned slot, int lock_word,
                                               longint locked_from, ref real cycle_offset,
                                               ref bit offset_set);
  logic [63:0] word[16];
  lgn_chan_state_t state;
  logic [63:0] expected[6];
  longint n;
  bit found, ok;
  for (int w = 0; w < 16; w++) word[w] = ring_word(slot, w);
  n = longint'(word[1]);
  found = 0;
  foreach (models[LoopChan].history[h])
  if (models[LoopChan].history[h].index == n) begin
    state = models[LoopChan].history[h];
    found = 1;
  end
  results.check(found && word[0][13:8] == LoopChan, $sformatf(
                "measurement record at slot 0x%0h: chan %0d sample %0d has no model state",
                slot,
                word[0][13:8],
                n
                ));
  if (!found) return;

  expected[0] = {
    16'd0,
    16'(lock_word < 0 ? word[0][47:32] : lock_word),
    3'd0,
    5'(models[LoopChan].setup.very_early),
    4'd0,
    models[LoopChan].gen,
    2'd0,
    6'(LoopChan),
    8'h01
  };
  expected[1] = 64'(state.index);
  expected[2] = {32'(state.code_pos >> 16), 2'd0, 14'(state.code_pos >> 48), 16'(state.epoch_ve)};
  expected[3] = {16'd0, 48'(state.theta)};
  expected[4] = 64'(longint'(state.cycles));
  expected[5] = 64'(state.freq);
  // The lock unit's flags in the lock status word (phase and false lock, mode
  // state, C/N0) are not part of this model
  ok = (word[0] & {LoopStatusBits, 32'hFFFF_FFFF}) == (expected[0] & {LoopStatusBits, 32'hFFFF_FFFF});
  for (int w = 1; w < 6; w++) ok &= word[w] == expected[w];
  for (int w = 6; w < 16; w++) ok &= word[w] == 0;
  if (lock_word < 0) ok &= (word[0][47:32] & 16'hFFF9) == 16'h0101 ||
                           (word[0][47:32] & 16'hFFF9) == 16'h0121;
  results.check(ok, $sformatf("measurement record of sample %0d at slot 0x%0h", n, slot));
  if (!ok)
    for (int w = 0; w < 6; w++)
    $display("  word %0d seen 0x%016h want 0x%016h", w, word[w], expected[w]);

  // accumulated carrier against the signal once the PLL holds
  if (n >= locked_from) begin
    real offset, freq_error;
    offset = true_phase(n) - nco_phase(int'(word[4]), longint'(word[3][47:0]));
    freq_error = word_hz(longint'(word[5])) - true_freq(n) * LgnSampleRate;
    if (!offset_set) begin
      cycle_offset = offset;
      offset_set   = 1;
    end
    $display(
        "measurement %0d: carrier %0.4f cycles from its first locked value, frequency error %0.1f Hz",
        n, offset - cycle_offset, freq_error);
    results.check(
        magnitude(offset - cycle_offset) < LoopCycleBound, $sformatf(
        "measurement %0d: carrier count off the signal by %0.4f cycles", n, offset - cycle_offset));
    results.check(magnitude(freq_error) < LoopRecordFreqBound, $sformatf(
                  "measurement %0d: frequency off the signal by %0.1f Hz", n, freq_error));
  end
endfunction

// One C/A style channel that pulls in with the FLL and then tracks a Doppler ramp with
// the FLL-assisted PLL, with measurement records on the whole run
task automatic test_closed_loop();
  lgn_code code;
  lgn_signal s;
  lgn_chan_setup setup;
  longint start, meas_first, handover, locked_from, last_index;
  real epoch_len, ti, ts, w0, fll_pull, fll_assist, dll;
  real phase_sum, phase_max, freq_sum, freq_square, quad_sum, inphase_sum, cycle_offset;
  int unsigned phase_count, freq_count, quad_count;
  logic [31:0] value, write_ptr;
  bit offset_set;

  bring_up();
  expect_updates = 1;
  epoch_len = epoch_samples(0, LoopCodeChips);
  ti = epoch_len / LgnSampleRate;
  ts = 1.0 / LgnSampleRate;

  // signal with data bits, a Doppler ramp and a carrier the channel starts away from
  code = lgn_ca_codes::make(5, LoopCodeChips);
  s = add_signal("g05", 0, code, null, LoopDoppler, 0.0, LoopCn0);
  s.carrier_rate = LoopRamp / (LgnSampleRate * LgnSampleRate);
  s.bit_epochs = 20;
  s.data_bits = new[50];
  foreach (s.data_bits[k]) s.data_bits[k] = rng.coin(0.5);
  loop_first_raw = front_end.count;
  loop_phase0 = s.carrier_phase;
  loop_freq0 = s.carrier_cps;
  loop_rate = s.carrier_rate;
  start = future_index(3000);
  place_signal(s, start, 0.0);

  // ring and timebase, one measurement every millisecond from shortly after the start
  setup_ring(32'h1000);
  meas_first = start + 1000;
  models[LoopChan].history_from = meas_first;
  models[LoopChan].history_to = meas_first + 64 * MeasPeriod;
  models[LoopChan].history_stride = MeasPeriod;
  host.write_ok(RegionMeasDma + 20'h004, MeasPeriod);
  host.write_ok(RegionMeasDma + 20'h008, 32'(meas_first));
  host.write_ok(RegionMeasDma + 20'h00C, 32'(meas_first >> 32));

  // pull-in set, a 1-state FLL with the halves half an epoch apart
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
  results.check(raw_count - index_offset < start, "channel was started after its start index");

  // three FLL time constants, then the FLL-assisted PLL set in mode 1
  wait_index(start + longint'(LoopPullInEpochs * epoch_len));
  w0 = LoopPllBn / 0.7845;
  fll_assist = 4.0 * LoopAssistBw * ti * ts / (ti / 2.0);
  host.write_ok(RegionTrackChannel + 20'(LoopChan * 'h100) + 20'h00, 32'h10);
  load_gain_set(LoopChan, 32'h0101_3101, 2.4 * w0 * ts, 1.1 * w0 * w0 * ti * ts,
                w0 * w0 * w0 * ti * ts * ts, fll_assist, 0.0, dll, generation[LoopChan]);
  handover = raw_count - index_offset;
  locked_from = handover + longint'(LoopSettleEpochs * epoch_len);

  // carrier phase of the NCO against the signal from the model state
  phase_sum = 0.0;
  phase_max = 0.0;
  phase_count = 0;
  while (raw_count - index_offset < start + longint'(LoopEpochs * epoch_len)) begin
    longint n;
    real error;
    wait_samples(LoopPhaseStride);
    n = model_count - index_offset;
    if (n < locked_from) continue;
    error = 360.0 * half_cycle_error(
        true_phase(n) - nco_phase(models[LoopChan].cycles, models[LoopChan].theta));
    phase_sum += error * error;
    if (magnitude(error) > phase_max) phase_max = magnitude(error);
    phase_count++;
  end
  last_index = raw_count - index_offset;

  // frequency of the updates against the signal at their apply sample
  freq_sum = 0.0;
  freq_square = 0.0;
  freq_count = 0;
  begin
    real pull_sum;
    int unsigned pull_count;
    pull_sum   = 0.0;
    pull_count = 0;
    foreach (loop_update_apply[k]) begin
      real error;
      error = word_hz(loop_update_freq[k]) - true_freq(loop_update_apply[k]) * LgnSampleRate;
      if (loop_update_apply[k] < handover && loop_update_apply[k] >= handover - 16 * epoch_len) begin
        pull_sum += error;
        pull_count++;
      end
      if (loop_update_apply[k] >= locked_from) begin
        freq_sum += error;
        freq_square += error * error;
        freq_count++;
      end
    end
    results.check(pull_count >= 14, $sformatf("%0d updates in the last 16 FLL epochs", pull_count));
    $display("pull-in: mean frequency error %0.1f Hz over the last %0d FLL updates",
             pull_sum / real'(pull_count), pull_count);
    results.check(magnitude(pull_sum / real'(pull_count)) < LoopPullInFreqBound, $sformatf(
                  "FLL mean frequency error %0.1f Hz, the bound is %0.0f Hz",
                  pull_sum / real'(pull_count),
                  LoopPullInFreqBound
                  ));
  end
  results.check(freq_count > 100, $sformatf("%0d updates in the locked window", freq_count));
  $display("PLL: frequency error mean %0.2f Hz, rms %0.1f Hz over %0d updates",
           freq_sum / real'(freq_count), $sqrt(freq_square / real'(freq_count)), freq_count);
  results.check(magnitude(freq_sum / real'(freq_count)) < LoopFreqMeanBound, $sformatf(
                "PLL mean frequency error %0.2f Hz", freq_sum / real'(freq_count)));
  results.check($sqrt(freq_square / real'(freq_count)) < LoopFreqRmsBound, $sformatf(
                "PLL rms frequency error %0.1f Hz", $sqrt(freq_square / real'(freq_count))));
  $display("PLL: phase error rms %0.2f deg, largest %0.2f deg over %0d samples",
           $sqrt(phase_sum / real'(phase_count)), phase_max, phase_count);
  results.check(phase_count > 500, $sformatf("%0d phase samples", phase_count));
  results.check($sqrt(phase_sum / real'(phase_count)) < LoopPhaseRmsBound, $sformatf(
                "PLL rms phase error %0.2f deg", $sqrt(phase_sum / real'(phase_count))));
  results.check(phase_max < LoopPhaseMaxBound, $sformatf(
                "PLL phase error reached %0.2f deg", phase_max));

  // prompt energy in I, noise included
  quad_sum = 0.0;
  inphase_sum = 0.0;
  quad_count = 0;
  foreach (loop_prompt_index[k])
    if (loop_prompt_index[k] >= locked_from) begin
      quad_sum += magnitude(loop_prompt_q[k]);
      inphase_sum += magnitude(loop_prompt_i[k]);
      quad_count++;
    end
  $display("PLL: sum |Q| / sum |I| of the prompt %0.3f over %0d dumps", quad_sum / inphase_sum,
           quad_count);
  results.check(quad_count > 100 && quad_sum < LoopQuadratureBound * inphase_sum, $sformatf(
                "prompt |Q| / |I| %0.3f over %0d dumps", quad_sum / inphase_sum, quad_count));

  // gain sets, mode and lock status after the handover
  host.read_expect(RegionTrackGlobal + 20'h020, 2, 32'hFFFF);
  host.read_expect(RegionTrackGlobal + 20'h024, 0, 32'hFFFF);
  host.read_expect(RegionTrackChannel + 20'(LoopChan * 'h100) + 20'h0C, 32'h1, 32'hF);
  host.read_ok(RegionTrackChannel + 20'(LoopChan * 'h100) + 20'h08, value);
  results.check(
      value[7:0] == 1 && value[9:8] == 1 && value[12] && !value[16] &&
                    value[23:20] == generation[LoopChan] && value[24],
      $sformatf("TRACK_STATUS 0x%08h, expected T 1, mode 1, loop on, running", value));
  host.read_expect(RegionTrackChannel + 20'(LoopChan * 'h100) + 20'h10, 32'h0121, LoopStatusBits);

  // every update in time
  host.read_expect(20'h048, 0, 32'hFFFF);
  host.read_expect(20'h010, 0, 32'h4);
  results.check(update_latency_max > 0 && update_latency_max < LoopOnTimeCycles, $sformatf(
                "an update came %0d cycles after its epoch, %0d leave it in time",
                update_latency_max,
                LoopOnTimeCycles
                ));

  // measurement records, whose samples the model has already passed
  host.read_ok(RegionMeasDma + 20'h034, write_ptr);
  offset_set   = 0;
  cycle_offset = 0.0;
  while (reader.read_ptr != write_ptr) begin
    logic [63:0] first;
    longint n;
    int lock_word;
    first = ring_word(reader.read_ptr, 0);
    n = longint'(ring_word(reader.read_ptr, 1));
    if (n < handover) lock_word = 'h0101;
    else if (n > handover + longint'(2.0 * epoch_len) + 400) lock_word = 'h0121;
    else lock_word = -1;
    if (first[7:0] != 8'h01)
      results.fail($sformatf("record at slot 0x%0h has kind 0x%02h", reader.read_ptr, first[7:0]));
    else check_loop_meas_record(reader.read_ptr, lock_word, locked_from, cycle_offset, offset_set);
    reader.meas_records++;
    reader.read_ptr = (reader.read_ptr + 128) % 32'h1000;
  end
  host.write_ok(RegionMeasDma + 20'h038, 32'(reader.read_ptr));
  results.check(
      reader.meas_records == int'((last_index - meas_first) / MeasPeriod) ||
                    reader.meas_records == int'((last_index - meas_first) / MeasPeriod) + 1,
      $sformatf("%0d measurement records up to sample %0d", reader.meas_records, last_index));
  results.check(offset_set, "no measurement record in the locked window");
  host.read_expect(RegionMeasDma + 20'h040, 0);
  host.read_expect(RegionMeasDma + 20'h044, 0);
  check_dump_count(LoopChan, LoopEpochs - 5);
endtask

task automatic run_loop_test(string name, output bit handled);
  handled = 1;
  case (name)
    "top_closed_loop": fork test_closed_loop(); join
    default: handled = 0;
  endcase
endtask
