// Top-level tests of the acquisition engine, included in tb_top

localparam real AcqCn0 = 45.0;
localparam real AcqBinHz = 500.0;

// Levels of the memory code search (C = 2,048, K = 4, RATIO 32, so PASS needs the peak
// above twice the second peak). Of 2,043 noise cells of one bin the largest stays below
// 22 times the noise power of one coherent sum in 999 of 1,000 searches, so the peak
// needs a coherent SNR of about 20 (13 dB) to clear 44 with three sigma to spare. The
// BOC(1,1) peak lies 0.2 chip from its nearest cell (-8 dB), the bin 100 Hz off the
// Doppler (-0.1 dB), and the resampler and the 4-bit quantizer cost about 1 dB, so
// detection needs 52 dB-Hz, and the test adds 3 dB. The weak case sits where the mean
// peak is below half the smallest likely second peak, so no detection is expected.
localparam real AcqMemoryCn0 = 55.0;
localparam real AcqMemoryWeakCn0 = 39.0;

lgn_acq_model acq_model;

function automatic lgn_signal acq_signal(string name, lgn_code code, real if_cps, real doppler_hz,
                                         real code_phase, real cn0_dbhz);
  lgn_signal s;
  s = lgn_scenario::make_signal(name, 0, code, null, if_cps, doppler_hz, code_phase,
                                amplitude_for(cn0_dbhz));
  s.carrier_phase = rng.uniform();
  front_end.band[0].signals.push_back(s);
  return s;
endfunction

task automatic acq_wait_idle(longint limit);
  logic [31:0] value;
  longint begin_cycle;
  begin_cycle = cycle;
  do begin
    wait_samples(2000);
    host.read_ok(RegionAcq + AcqRegStatus, value);
  end while (value[1:0] != 0 && cycle - begin_cycle < limit);
  results.check(value[1:0] == 0, $sformatf(
                "acquisition still busy %0d cycles after its command", cycle - begin_cycle));
endtask

// Capture and search in one command, then the model from CAP_INDEX on; returns CAP_INDEX
task automatic acq_run(lgn_acq_config c, output longint first);
  lgn_reg_write_t writes[$];
  logic [31:0] low, high, value;
  int unsigned wrong;
  longint cycles_before;
  bit full;
  c.capture_writes(writes, RegionAcq);
  c.search_writes(writes, RegionAcq);
  host.write_list(writes);
  host.write_ok(20'h014, 32'h1 << IrqAcqDone);

  // conditioned samples are kept from the model's present sample on
  acq_cond_i.delete();
  acq_cond_q.delete();
  acq_cond_first = model_count - index_offset;
  acq_record = 1;
  cycles_before = cycle;
  host.write_ok(RegionAcq + AcqRegCtrl, AcqCmdCapture | AcqCmdSearch);
  acq_wait_idle(longint'(c.cap_len) * 4 * 25 * 8 + c.pass_cycles() + 40000);
  $display("capture of %0d words and search took %0d cycles", c.cap_len, cycle - cycles_before);
  host.read_expect(20'h010, 32'h1 << IrqAcqDone, 32'h1 << IrqAcqDone);
  results.check(irq === 1'b1, "irq_o low after ACQ_DONE with its enable set");
  host.write_ok(20'h010, 32'h1 << IrqAcqDone);
  repeat (2) @(posedge clk);
  results.check(irq === 1'b0, "irq_o high after ACQ_DONE was cleared");
  feed_models(raw_count);
  acq_record = 0;

  // the model captures from the first input sample
  host.read_ok(RegionAcq + AcqRegCapIndex, low);
  host.read_ok(RegionAcq + AcqRegCapIndex + 4, high);
  first = longint'({high, low});
  results.check(first >= acq_cond_first && first < acq_cond_first + acq_cond_i.size(), $sformatf(
                "CAP_INDEX %0d outside the samples driven after the command (from %0d)",
                first,
                acq_cond_first
                ));
  acq_model.capture_start(c, longint'(if_word[0]));
  full = 0;
  for (int n = int'(first - acq_cond_first); n < acq_cond_i.size(); n++) begin
    int value_i, value_q;
    value_i = (n >= 0) ? acq_cond_i[n] : 0;
    value_q = (n >= 0) ? acq_cond_q[n] : 0;
    if (n >= 0 && !full) full = acq_model.capture_step(value_i, value_q);
  end
  results.check(acq_model.snap_valid, "the samples after CAP_INDEX do not fill the snapshot");

  // snapshot read back word by word
  host.write_ok(RegionAcq + AcqRegSnapAddr, 0);
  wrong = 0;
  for (int unsigned w = 0; w < c.cap_len; w++) begin
    host.read_ok(RegionAcq + AcqRegSnapData, value);
    if (value != acq_model.word(w)) begin
      if (wrong < 5)
        $display("snapshot word %0d reads 0x%08h, expected 0x%08h", w, value, acq_model.word(w));
      wrong++;
    end
  end
  results.check(wrong == 0, $sformatf("%0d of %0d snapshot words differ", wrong, c.cap_len));

  // results against the model
  acq_model.search(c, cram);
  $display("model: %s", acq_model.describe());
  host.read_expect(RegionAcq + AcqRegPeak, acq_model.result.peak);
  host.read_expect(RegionAcq + AcqRegPeakCell, acq_model.result.peak_cell);
  host.read_expect(RegionAcq + AcqRegPeakBin, acq_model.result.peak_bin);
  host.read_expect(RegionAcq + AcqRegPeakFreq, acq_model.result.peak_freq);
  host.read_expect(RegionAcq + AcqRegSecond, acq_model.result.second);
  host.read_expect(RegionAcq + AcqRegSecondCell, acq_model.result.second_cell);
  host.read_expect(RegionAcq + AcqRegStatus, {24'd0, 1'b0, 1'b1, acq_model.result.pass, 1'b1, 4'd0});
  host.read_ok(RegionAcq + AcqRegSearchCycles, value);
  $display("SEARCH_CYCLES %0d for %0d pass cycles", value, c.pass_cycles());
  results.check(longint'(value) >= c.pass_cycles() &&
                longint'(value) <= c.pass_cycles() + AcqFixedCycles, $sformatf(
                "SEARCH_CYCLES %0d, expected %0d plus at most %0d",
                value,
                c.pass_cycles(),
                AcqFixedCycles
                ));
endtask

// The peak must lie within half a chip and one bin of the signal at CAP_INDEX
task automatic acq_check_truth(lgn_acq_config c, lgn_signal s, real doppler_hz, longint first);
  real chip;
  int unsigned expected_cell, distance;
  real bin_error;
  chip = s.code_phase_ahead(first + index_offset - front_end.count);
  chip = chip - real'(c.code_len) * $floor(chip / real'(c.code_len));
  expected_cell = int'($floor(2.0 * chip + 0.5)) % c.cells();
  distance = lgn_acq_model::cyclic_distance(acq_model.result.peak_cell, expected_cell, c.cells());
  bin_error = c.bin_hz(acq_model.result.peak_bin) - doppler_hz;
  $display("signal at cell %0d and %0.1f Hz, peak at cell %0d and %0.1f Hz", expected_cell,
           doppler_hz, acq_model.result.peak_cell, c.bin_hz(acq_model.result.peak_bin));
  results.check(distance <= 1, $sformatf(
                "peak %0d half chips from the signal's code phase", distance));
  results.check(magnitude(bin_error) <= AcqBinHz, $sformatf(
                "peak bin %0.1f Hz from the signal's Doppler", bin_error));
  results.check(acq_model.result.pass, "the ratio test fails on the signal");
endtask

// GPS C/A satellite at a given L1 IF
task automatic test_acq_ca(real if_hz, real doppler_hz, int unsigned words, int unsigned intervals);
  lgn_code code;
  lgn_signal s;
  lgn_acq_config c;
  longint first;
  bring_up(0);
  set_if(0, if_hz / LgnSampleRate);
  start_strobes();
  code = lgn_ca_codes::make(14, 1023);
  s = acq_signal("g14", code, if_hz / LgnSampleRate, doppler_hz, 611.3, AcqCn0);
  wait_samples(300);
  c = new();
  c.use_lfsr(code.lfsr);
  c.code_len = 1023;
  c.cap_len = words;
  c.coh_len = 2046;
  c.nc_count = intervals;
  c.center_bins(9, AcqBinHz);
  acq_run(c, first);
  acq_check_truth(c, s, doppler_hz, first);
endtask

// E1-like memory code with BOC(1,1) from the code RAM, above or below the level the
// ratio test needs
task automatic test_acq_memory(real cn0, bit detect);
  lgn_code code;
  lgn_signal s;
  lgn_acq_config c;
  longint first;
  bring_up();
  code = lgn_memory_codes::make("e1", 1024, 1, rng);
  load_code(code, 'h200);
  s = acq_signal("e1", code, IfL1, -600.0, 100.7, cn0);
  wait_samples(300);
  c = new();
  c.src = 2;
  c.boc = 1;
  c.mem_base = 'h200;
  c.code_len = 1024;
  c.cap_len = 2048;
  c.coh_len = 2048;
  c.nc_count = 4;
  c.center_bins(5, AcqBinHz);
  acq_run(c, first);
  if (detect) acq_check_truth(c, s, -600.0, first);
  else results.check(!acq_model.result.pass, "the ratio test passes below its detection level");
endtask

// Noise only: the ratio test fails
task automatic test_acq_no_signal();
  lgn_code code;
  lgn_acq_config c;
  longint first;
  bring_up(0);
  set_if(0, 1.0e6 / LgnSampleRate);
  start_strobes();
  code = lgn_ca_codes::make(30, 1023);
  wait_samples(300);
  c = new();
  c.use_lfsr(code.lfsr);
  c.code_len = 1023;
  c.cap_len = 2046;
  c.coh_len = 2046;
  c.nc_count = 4;
  c.center_bins(5, AcqBinHz);
  acq_run(c, first);
  results.check(!acq_model.result.pass, "the ratio test passes on noise alone");
endtask

// Short C/A-style code acquired, then a channel started from the result alone, with the
// gain sets of the closed-loop test, pulls in and holds phase lock
task automatic test_acq_track();
  lgn_code code;
  lgn_signal s;
  lgn_acq_config c;
  lgn_chan_setup setup;
  longint first, start, handover, locked_from;
  real epoch_len, ti, ts, w0, fll_pull, fll_assist, dll;
  real chip_rate, chip, doppler, phase_sum, phase_max, quad_sum, inphase_sum;
  int unsigned phase_count, quad_count;

  bring_up();
  expect_updates = 1;
  epoch_len = epoch_samples(0, LoopCodeChips);
  ti = epoch_len / LgnSampleRate;
  ts = 1.0 / LgnSampleRate;
  code = lgn_ca_codes::make(5, LoopCodeChips);
  s = add_signal("g05", 0, code, null, LoopDoppler, 17.3, LoopCn0);
  s.bit_epochs = 20;
  s.data_bits = new[50];
  foreach (s.data_bits[k]) s.data_bits[k] = rng.coin(0.5);
  loop_first_raw = front_end.count;
  loop_phase0 = s.carrier_phase;
  loop_freq0 = s.carrier_cps;
  loop_rate = 0.0;
  wait_samples(300);

  c = new();
  c.use_lfsr(code.lfsr);
  c.code_len = LoopCodeChips;
  c.cap_len = 512;
  c.coh_len = 1024;
  c.nc_count = 2;
  c.center_bins(11, 250.0);
  acq_run(c, first);
  acq_check_truth(c, s, LoopDoppler, first);

  // start parameters from PEAK_CELL and PEAK_FREQ only, prompt at the acquired code phase
  doppler = c.bin_hz(acq_model.result.peak_bin);
  chip_rate = (lgn_band_info::chip_hz[0] + doppler * lgn_band_info::chip_hz[0] /
               lgn_band_info::carrier_hz[0]) / LgnSampleRate;
  start = future_index(3000);
  chip = real'(acq_model.result.peak_cell) / 2.0 + real'(start - first) * chip_rate + 1.0;
  chip = chip - real'(LoopCodeChips) * $floor(chip / real'(LoopCodeChips));
  setup = new(LoopChan);
  setup.band = 0;
  setup.code_len = LoopCodeChips;
  setup.early = 4;
  setup.very_early = 8;
  setup.code_ratio = lgn_band_info::code_ratio(0);
  setup.start_index = start;
  setup.carr_freq = lgn_band_info::word48(IfL1 + doppler / LgnSampleRate);
  setup.code_freq = lgn_band_info::word48(lgn_band_info::chip_hz[0] / LgnSampleRate);
  setup.chip = $unsigned(int'($floor(chip)));
  setup.code_frac = longint'($floor((chip - $floor(chip)) * 281474976710656.0));
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  $display("channel started at chip %0.3f and %0.1f Hz from the acquisition result", chip,
           doppler);

  fll_pull = 4.0 * LoopPullInBw * ti * ts / (ti / 2.0);
  dll = 2.0 * (4.0 * LoopDllBn) * 0.5 * ts;
  configure(setup);
  load_gain_set(LoopChan, 32'h0101_1001, 0.0, 0.0, 0.0, fll_pull, 0.0, dll,
                generation[LoopChan] + 1);
  loop_watch = 1;
  start_channel(setup);
  wait_index(start + longint'(LoopPullInEpochs * epoch_len));
  w0 = LoopPllBn / 0.7845;
  fll_assist = 4.0 * LoopAssistBw * ti * ts / (ti / 2.0);
  host.write_ok(RegionTrackChannel + 20'(LoopChan * 'h100) + 20'h00, 32'h10);
  load_gain_set(LoopChan, 32'h0101_3101, 2.4 * w0 * ts, 1.1 * w0 * w0 * ti * ts,
                w0 * w0 * w0 * ti * ts * ts, fll_assist, 0.0, dll, generation[LoopChan]);
  handover = raw_count - index_offset;
  locked_from = handover + longint'(LoopSettleEpochs * epoch_len);

  // phase against the signal and prompt energy in I once the PLL has settled
  phase_sum = 0.0;
  phase_max = 0.0;
  phase_count = 0;
  while (raw_count - index_offset < locked_from + longint'(60.0 * epoch_len)) begin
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
  $display("PLL after acquisition: phase error rms %0.2f deg, largest %0.2f deg", $sqrt(
           phase_sum / real'(phase_count)), phase_max);
  results.check(phase_count > 200 && $sqrt(phase_sum / real'(phase_count)) < LoopPhaseRmsBound,
                $sformatf("rms phase error %0.2f deg after acquisition",
                          $sqrt(phase_sum / real'(phase_count))));
  results.check(phase_max < LoopPhaseMaxBound, $sformatf(
                "phase error reached %0.2f deg after acquisition", phase_max));
  quad_sum = 0.0;
  inphase_sum = 0.0;
  quad_count = 0;
  foreach (loop_prompt_index[k])
  if (loop_prompt_index[k] >= locked_from) begin
    quad_sum += magnitude(loop_prompt_q[k]);
    inphase_sum += magnitude(loop_prompt_i[k]);
    quad_count++;
  end
  results.check(quad_count > 40 && quad_sum < LoopQuadratureBound * inphase_sum, $sformatf(
                "prompt |Q| / |I| %0.3f over %0d dumps after acquisition", quad_sum / inphase_sum,
                quad_count));
endtask

task automatic run_acq_test(string name, output bit handled);
  handled = 1;
  if (acq_model == null) acq_model = new();
  case (name)
    "top_acq_if0": test_acq_ca(0.0, 1730.0, 10230, 20);
    "top_acq_if1m": test_acq_ca(1.0e6, -2240.0, 4092, 4);
    "top_acq_if2m": test_acq_ca(2.046e6, 880.0, 4092, 4);
    "top_acq_memory": test_acq_memory(AcqMemoryCn0, 1);
    "top_acq_memory_weak": test_acq_memory(AcqMemoryWeakCn0, 0);
    "top_acq_no_signal": test_acq_no_signal();
    "top_acq_track": test_acq_track();
    default: handled = 0;
  endcase
endtask
