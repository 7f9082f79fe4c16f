// Tests of the acquisition engine, included in tb_acq

// Every lane of a search that fits one block, with cells past N read as c mod N
task automatic test_lanes();
  lgn_code code;
  lgn_acq_echo echoes[$];
  lgn_acq_config c;
  code = lgn_ca_codes::make(7, 255);
  echoes.push_back(echo(code, 0, 137, 1500.0, 1.2));
  synth_snapshot(model, echoes, 1.5, 2048, rng);
  load_snapshot(512);
  c = lfsr_config(code, 1024, 2);
  c.dopp_start = hz_word(1500.0);
  search(c, "lanes, one bin", 1);
  results.check(model.result.peak_cell == 137, $sformatf(
                "scenario: the model puts the peak at cell %0d", model.result.peak_cell));

  // the squaring shift, then a second code of 256 chips, whose last lane block is full
  c.sq_shift = 3;
  search(c, "lanes, SQ_SHIFT 3", 1);
  code = lgn_ca_codes::make(19, 256);
  echoes.delete();
  echoes.push_back(echo(code, 0, 511, -700.0, 1.0));
  synth_snapshot(model, echoes, 1.5, 4096, rng);
  load_snapshot(1024);
  c = lfsr_config(code, 2048, 2);
  c.dopp_start = hz_word(-700.0);
  search(c, "lanes, 512 cells", 1);
endtask

// Bins on both sides of a signal that sits on a bin edge, with positive and negative steps
task automatic test_bins();
  lgn_code code;
  lgn_acq_echo echoes[$];
  lgn_acq_config c;
  code = lgn_ca_codes::make(12, 127);
  echoes.push_back(echo(code, 0, 40, 1250.0, 0.9));
  echoes.push_back(echo(code, 0, 200, -2000.0, 0.5));
  synth_snapshot(model, echoes, 1.5, 4096, rng);
  load_snapshot(1024);
  c = lfsr_config(code, 2048, 2);
  c.dopp_start = hz_word(-2500.0);
  c.dopp_step = hz_word(500.0);
  c.dopp_count = 11;
  search(c, "bins, edge between 1000 and 1500 Hz");
  results.check(model.result.peak_cell == 40 && model.result.peak_bin inside {7, 8}, $sformatf(
                "scenario: the model puts the peak at cell %0d bin %0d",
                model.result.peak_cell,
                model.result.peak_bin
                ));
  c.dopp_start = hz_word(2500.0);
  c.dopp_step = hz_word(-500.0);
  search(c, "bins, negative step", 1);
  c.dopp_start = 32'h7FFF_FF00;
  c.dopp_step = hz_word(333.0);
  c.dopp_count = 3;
  search(c, "bins, frequency word wrapping");
  c.center_bins(21, 500.0);
  c.nc_count = 1;
  search(c, "bins, 21 bins of 500 Hz");

  // 600 cells: two blocks in every bin, so the search changes block within a bin and bin
  // after the last block
  code = lgn_ca_codes::make(23, 300);
  echoes.delete();
  echoes.push_back(echo(code, 0, 555, -500.0, 0.9));
  echoes.push_back(echo(code, 0, 90, 500.0, 0.6));
  synth_snapshot(model, echoes, 1.5, 4096, rng);
  load_snapshot(1024);
  c = lfsr_config(code, 2048, 2);
  c.center_bins(3, 500.0);
  search(c, "bins, two blocks per bin", 1);
  results.check(model.result.peak_cell == 555 && model.result.peak_bin == 0, $sformatf(
                "scenario: the model puts the peak at cell %0d bin %0d",
                model.result.peak_cell,
                model.result.peak_bin
                ));
endtask

// Second peak near the code wrap: a copy two cells away is excluded, one three cells away
// is the second peak, both across the wrap. The excluded copy, with the half-chip side lobe
// of the far one, stands above the far copy, so a wrong distance rule picks it.
task automatic wrap_case(lgn_code code, int unsigned peak, int unsigned near, int unsigned far,
                         string what);
  lgn_acq_echo echoes[$];
  lgn_acq_config c;
  echoes.push_back(echo(code, 0, peak, 0.0, 3.0));
  echoes[0].phase = 0.0;
  echoes.push_back(echo(code, 0, near, 0.0, 1.5));
  echoes[1].phase = 0.0;
  echoes.push_back(echo(code, 0, far, 0.0, 1.0));
  echoes[2].phase = 0.0;
  synth_snapshot(model, echoes, 1.0, 2048, rng);
  load_snapshot(512);
  c = lfsr_config(code, 2048, 1);
  c.ratio = 20;
  search(c, what, 1);
  results.check(model.result.peak_cell == peak && model.result.second_cell == far, $sformatf(
                "%s scenario: the model gives peak %0d and second %0d, meant %0d and %0d",
                what,
                model.result.peak_cell,
                model.result.second_cell,
                peak,
                far
                ));
endtask

task automatic test_wrap();
  lgn_code code;
  code = lgn_ca_codes::make(21, 127);
  wrap_case(code, 1, 253, 252, "peak at cell 1");
  wrap_case(code, 252, 0, 1, "peak at cell 252");
  wrap_case(code, 0, 2, 3, "peak at cell 0");
  wrap_case(code, 253, 1, 2, "peak at cell 253");
endtask

// Ratio test on both sides of the threshold, and a snapshot of zeros
task automatic test_ratio();
  lgn_code code;
  lgn_acq_echo echoes[$];
  lgn_acq_config c;
  longint unsigned peak, second;
  int unsigned threshold;
  code = lgn_ca_codes::make(4, 127);
  echoes.push_back(echo(code, 0, 77, 900.0, 0.35));
  synth_snapshot(model, echoes, 1.5, 2048, rng);
  load_snapshot(512);
  c = lfsr_config(code, 1024, 2);
  c.dopp_start = hz_word(900.0);
  search(c, "ratio, first look");
  peak = model.result.peak;
  second = model.result.second;
  results.check(second > 0 && 16 * peak < 255 * second && 16 * peak > 16 * second, $sformatf(
                "scenario: peak %0d and second %0d leave no threshold to test", peak, second));

  // smallest RATIO that fails is ceil(16 peak / second)
  threshold = int'((16 * peak + second - 1) / second);
  c.ratio = threshold - 1;
  search(c, "ratio just below");
  results.check(model.result.pass, "scenario: the model fails the lower threshold");
  c.ratio = threshold;
  search(c, "ratio just above");
  results.check(!model.result.pass, "scenario: the model passes the upper threshold");

  // every cell zero: peak at cell 0 of bin 0, second at cell 3, no pass
  foreach (model.snap_i[n]) begin
    model.snap_i[n] = 0;
    model.snap_q[n] = 0;
  end
  load_snapshot(512);
  c.ratio = 1;
  c.dopp_count = 4;
  c.dopp_step = hz_word(500.0);
  search(c, "zero snapshot");
  results.check(
      model.result.peak_cell == 0 && model.result.second_cell == 3 && !model.result.pass,
      "scenario: the model does not give cell 0, cell 3 and no pass for a zero snapshot");
endtask

// Memory codes from the code RAM, with and without the subcarrier
task automatic test_memory();
  lgn_code code;
  lgn_acq_echo echoes[$];
  lgn_acq_config c;
  lgn_reg_write_t writes[$];
  code = lgn_memory_codes::make("e1", 240, 1, rng);
  cram.pack('h123, code.chips, code.chip_count, writes);
  echoes.push_back(echo(code, 1, 301, -300.0, 1.0));
  synth_snapshot(model, echoes, 1.5, 2048, rng);
  load_snapshot(512);
  c = new();
  c.code_len = 240;
  c.src = 2;
  c.boc = 1;
  c.mem_base = 'h123;
  c.coh_len = 1024;
  c.nc_count = 2;
  c.center_bins(3, 300.0);
  search(c, "memory code with BOC", 1);
  results.check(model.result.peak_cell == 301, "scenario: the model misses the BOC signal");

  // the same snapshot without the subcarrier, and a 256-chip code at the end of the RAM
  c.boc = 0;
  search(c, "memory code without BOC");
  code = lgn_memory_codes::make("mem256", 256, 0, rng);
  writes.delete();
  cram.pack('h3FF8, code.chips, code.chip_count, writes);
  echoes.delete();
  echoes.push_back(echo(code, 0, 5, 0.0, 1.0));
  synth_snapshot(model, echoes, 1.5, 4096, rng);
  load_snapshot(1024);
  c.code_len = 256;
  c.mem_base = 'h3FF8;
  c.coh_len = 2048;
  c.center_bins(1, 0.0);
  search(c, "memory code at the end of the code RAM", 1);
endtask

// Capture through the sample input at a nonzero IF, compared word by word
task automatic capture_case(real if_hz, real doppler_hz, int unsigned words, bit separate,
                            string what);
  lgn_code code;
  lgn_signal s;
  lgn_acq_config c;
  logic [31:0] low, high, value;
  longint first;
  int unsigned wrong;
  longint taken;
  real chip_at_first;
  int unsigned expected_cell, distance;
  bit full;
  code = lgn_ca_codes::make(9, 127);
  source = new();
  source.noise_sigma = 1.0;
  source.scale = 2.0;
  s = lgn_scenario::make_signal("g09", 0, code, null, if_hz / LgnSampleRate, doppler_hz, 0.0,
                                0.3);
  s.code_phase = 33.25;
  s.carrier_phase = rng.uniform();
  source.signals.push_back(s);
  if_l1 = CarrFreqW'(lgn_band_info::word48(if_hz / LgnSampleRate));
  samples_on = 1;
  repeat (200) @(posedge clk);

  c = lfsr_config(code, 1024, 2);
  c.cap_len = words;
  c.center_bins(7, 500.0);
  begin
    lgn_reg_write_t writes[$];
    c.capture_writes(writes, Base);
    write_list(writes);
  end
  program_search(c);
  if (separate) begin
    logic [31:0] value;
    int unsigned pulses_before;
    pulses_before = done_pulses;
    write_reg(AcqRegCtrl, AcqCmdCapture);
    wait_idle(longint'(words) * 4 * 24 * 8 + 20000, taken);
    status(value);
    results.check(value[1:0] == 0 && value[4] && value[6] && !value[7], $sformatf(
                  "%s: STATUS 0x%02h after a capture alone, expected done and snapshot valid",
                  what,
                  value[7:0]
                  ));
    results.check(done_pulses == pulses_before + 1, "a capture alone gave no single done pulse");
    write_reg(AcqRegCtrl, AcqCmdSearch);
    wait_idle(c.pass_cycles() + 20000, taken);
  end else begin
    write_reg(AcqRegCtrl, AcqCmdCapture | AcqCmdSearch);
    wait_idle(longint'(words) * 4 * 24 * 8 + c.pass_cycles() + 20000, taken);
  end

  // model capture from the first input sample
  read_reg(AcqRegCapIndex, low);
  read_reg(AcqRegCapIndex + 4, high);
  first = longint'({high, low});
  model.capture_start(c, longint'(if_l1));
  full = 0;
  for (int m = int'(first); m < hist_i.size(); m++) begin
    int value_i, value_q;
    value_i = hist_i[m];
    value_q = hist_q[m];
    if (!full) full = model.capture_step(value_i, value_q);
  end
  results.check(model.snap_valid, $sformatf(
                "%s: %0d input samples from %0d do not fill the snapshot",
                what,
                hist_i.size() - first,
                first
                ));
  write_reg(AcqRegSnapAddr, 0);
  wrong = 0;
  for (int unsigned w = 0; w < words; w++) begin
    read_reg(AcqRegSnapData, value);
    if (value != model.word(w)) begin
      if (wrong < 5)
        $display("%s: snapshot word %0d reads 0x%08h, expected 0x%08h", what, w, value,
                 model.word(w));
      wrong++;
    end
  end
  results.check(wrong == 0, $sformatf("%s: %0d of %0d snapshot words differ", what, wrong, words));
  model.search(c, cram);
  check_results(what);

  // the peak falls within half a chip of the signal at the first input sample
  chip_at_first = s.code_phase_ahead(first - next_index);
  expected_cell = int'($floor(2.0 * chip_at_first + 0.5)) % c.cells();
  distance = lgn_acq_model::cyclic_distance(model.result.peak_cell, expected_cell, c.cells());
  results.check(distance <= 1 && model.result.pass, $sformatf(
                "%s: peak at cell %0d, the signal is at cell %0d", what, model.result.peak_cell,
                expected_cell));
  samples_on = 0;
  hist_i.delete();
  hist_q.delete();
  next_index = 0;
  repeat (16) @(posedge clk);
  reset_block();
endtask

task automatic test_capture();
  capture_case(0.0, 1000.0, 520, 0, "capture at zero IF");
  capture_case(1.0e6, -1500.0, 520, 1, "capture alone at 1 MHz IF, then a search");
  capture_case(2.046e6, 500.0, 520, 0, "capture at 2.046 MHz IF");
endtask

// Aborts of a capture, of a search and while idle, a reset in a search, and a command
// in the first cycle after each
task automatic test_abort();
  lgn_code code;
  lgn_acq_echo echoes[$];
  lgn_acq_config c, longer;
  lgn_acq_result_t kept;
  logic [31:0] value;
  longint taken;
  int unsigned pulses_before;
  code = lgn_ca_codes::make(15, 127);
  echoes.push_back(echo(code, 0, 99, 0.0, 1.0));
  synth_snapshot(model, echoes, 1.5, 8192, rng);
  load_snapshot(2048);
  c = lfsr_config(code, 1024, 1);
  search(c, "abort, first search");
  kept = model.result;

  // search aborted half-way keeps the results of the last one
  longer = lfsr_config(code, 2048, 4);
  longer.center_bins(9, 250.0);
  program_search(longer);
  pulses_before = done_pulses;
  write_reg(AcqRegCtrl, AcqCmdSearch);
  repeat (longer.pass_cycles() / 2) @(posedge clk);
  status(value);
  results.check(value[1:0] == 2 && !value[4], $sformatf(
                "STATUS 0x%02h in a search, expected state 2 and DONE clear", value[7:0]));
  expect_reg(AcqRegPeak, kept.peak, "PEAK during a search");
  write_reg(AcqRegCodeLen, 127, 1);
  write_reg(AcqRegCtrl, AcqCmdSearch, 1);
  read_reg(AcqRegLaneData, value, 1);
  read_reg(AcqRegSnapData, value, 1);
  write_reg(AcqRegCtrl, AcqCmdAbort | AcqCmdSearch);
  write_reg(AcqRegCtrl, AcqCmdSearch);
  write_reg(AcqRegCtrl, AcqCmdAbort);
  repeat (8) @(posedge clk);
  status(value);
  results.check(value[1:0] == 0 && !value[4] && value[6] && value[7], $sformatf(
                "STATUS 0x%02h after an aborted search, expected idle, aborted, snapshot valid",
                value[7:0]));
  results.check(done_pulses == pulses_before, "an aborted search raised done");
  expect_reg(AcqRegPeak, kept.peak, "PEAK after an abort");
  expect_reg(AcqRegPeakCell, kept.peak_cell, "PEAK_CELL after an abort");
  expect_reg(AcqRegSecond, kept.second, "SECOND after an abort");
  expect_reg(AcqRegCohLen, 2048, "COH_LEN after an abort");

  // abort while idle changes nothing, and a search follows at once
  write_reg(AcqRegCtrl, AcqCmdAbort);
  status(value);
  results.check(value[7] && !value[4], "ABORT while idle changed STATUS");
  write_reg(AcqRegCtrl, AcqCmdAbort);
  write_reg(AcqRegCtrl, AcqCmdSearch);
  model.search(longer, cram);
  pulses_before = done_pulses;
  wait_idle(longer.pass_cycles() + 20000, taken);
  results.check(done_pulses == pulses_before + 1, "search after an abort: no single done pulse");
  check_results("search in the cycle after an abort");

  // capture aborted: snapshot invalid, SEARCH refused
  samples_on = 1;
  source = new();
  source.noise_sigma = 2.0;
  write_reg(AcqRegCapLen, 2048);
  write_reg(AcqRegCtrl, AcqCmdCapture);
  repeat (20000) @(posedge clk);
  status(value);
  results.check(value[1:0] == 1 && !value[6], $sformatf(
                "STATUS 0x%02h in a capture, expected state 1, snapshot not valid", value[7:0]));
  write_reg(AcqRegCtrl, AcqCmdAbort);
  repeat (8) @(posedge clk);
  status(value);
  results.check(value[1:0] == 0 && !value[6] && value[7] && !value[4], $sformatf(
                "STATUS 0x%02h after an aborted capture", value[7:0]));
  write_reg(AcqRegCtrl, AcqCmdSearch, 1);
  samples_on = 0;

  // reset in a search: every register back to its reset value
  load_snapshot(2048);
  program_search(longer);
  write_reg(AcqRegCtrl, AcqCmdSearch);
  repeat (5000) @(posedge clk);
  rst_n <= 0;
  req = '0;
  repeat (3) @(posedge clk);
  rst_n <= 1;
  check_reset_values("after a reset in a search");
  write_reg(AcqRegCtrl, AcqCmdSearch, 1);
  load_snapshot(2048);
  search(c, "search after a reset");
endtask

task automatic check_reset_values(string what);
  lgn_acq_config d;
  d = new();
  expect_reg(AcqRegStatus, 0, {what, " STATUS"});
  expect_reg(AcqRegCapLen, d.cap_len, {what, " CAP_LEN"});
  expect_reg(AcqRegRate, d.rate, {what, " RATE"});
  expect_reg(AcqRegCapShift, d.cap_shift, {what, " CAP_SHIFT"});
  expect_reg(AcqRegCapIndex, 0, {what, " CAP_INDEX"});
  expect_reg(AcqRegCapIndex + 4, 0, {what, " CAP_INDEX high"});
  expect_reg(AcqRegSnapAddr, 0, {what, " SNAP_ADDR"});
  expect_reg(AcqRegCodeLen, d.code_len, {what, " CODE_LEN"});
  expect_reg(AcqRegCodeCfg, 0, {what, " CODE_CFG"});
  expect_reg(AcqRegCodeTaps, 0, {what, " CODE_TAPS"});
  expect_reg(AcqRegCodeInit, 0, {what, " CODE_INIT"});
  expect_reg(AcqRegCodeShort, 0, {what, " CODE_SHORT"});
  expect_reg(AcqRegCodeMem, 0, {what, " CODE_MEM"});
  expect_reg(AcqRegCohLen, d.coh_len, {what, " COH_LEN"});
  expect_reg(AcqRegNcCount, d.nc_count, {what, " NC_COUNT"});
  expect_reg(AcqRegDoppStart, 0, {what, " DOPP_START"});
  expect_reg(AcqRegDoppStep, 0, {what, " DOPP_STEP"});
  expect_reg(AcqRegDoppCount, d.dopp_count, {what, " DOPP_COUNT"});
  expect_reg(AcqRegSqShift, 0, {what, " SQ_SHIFT"});
  expect_reg(AcqRegRatio, d.ratio, {what, " RATIO"});
  expect_reg(AcqRegPeak, 0, {what, " PEAK"});
  expect_reg(AcqRegPeakCell, 0, {what, " PEAK_CELL"});
  expect_reg(AcqRegPeakBin, 0, {what, " PEAK_BIN"});
  expect_reg(AcqRegPeakFreq, 0, {what, " PEAK_FREQ"});
  expect_reg(AcqRegSecond, 0, {what, " SECOND"});
  expect_reg(AcqRegSecondCell, 0, {what, " SECOND_CELL"});
  expect_reg(AcqRegSearchCycles, 0, {what, " SEARCH_CYCLES"});
endtask

// Values out of range and commands that must be refused
task automatic test_errors();
  lgn_code code;
  lgn_acq_config c;
  logic [31:0] value;
  check_reset_values("after reset");
  expect_reg(AcqRegCtrl, 0, "CTRL");

  // out of range, each answering SLVERR and keeping the old value
  write_reg(AcqRegCapLen, 0, 1);
  write_reg(AcqRegCapLen, 10241, 1);
  write_reg(AcqRegRate, 32'h07FF_FFFF, 1);
  write_reg(AcqRegCodeLen, 7, 1);
  write_reg(AcqRegCohLen, 1023, 1);
  write_reg(AcqRegCohLen, 40961, 1);
  write_reg(AcqRegNcCount, 0, 1);
  write_reg(AcqRegDoppCount, 0, 1);
  write_reg(AcqRegSnapAddr, 10240, 1);
  write_reg(AcqRegStatus, 0, 1);
  write_reg(AcqRegPeak, 0, 1);
  write_reg(AcqRegLaneData, 0, 1);
  write_reg(AcqRegCapIndex, 0, 1);
  read_reg(20'h0A0, value, 1);
  write_reg(20'h0A0, 0, 1);
  check_reset_values("after refused writes");

  // the edges of the ranges are taken
  write_reg(AcqRegCapLen, 1);
  write_reg(AcqRegCapLen, 10240);
  write_reg(AcqRegRate, 32'h0800_0000);
  write_reg(AcqRegCodeLen, 8);
  write_reg(AcqRegCodeLen, 16383);
  write_reg(AcqRegCohLen, 1024);
  write_reg(AcqRegCohLen, 40960);
  write_reg(AcqRegNcCount, 255);
  write_reg(AcqRegDoppCount, 255);
  write_reg(AcqRegSnapAddr, 10239);
  expect_reg(AcqRegSnapAddr, 10239, "SNAP_ADDR");

  // SEARCH with no snapshot, then the refused settings with one
  code = lgn_ca_codes::make(2, 127);
  c = lfsr_config(code, 1024, 1);
  program_search(c);
  write_reg(AcqRegCtrl, AcqCmdSearch, 1);
  foreach (model.snap_i[n]) begin
    model.snap_i[n] = rng.range(-8, 7);
    model.snap_q[n] = rng.range(-8, 7);
  end
  write_reg(AcqRegCapLen, 300);
  load_snapshot(300);
  write_reg(AcqRegNcCount, 2);
  write_reg(AcqRegCtrl, AcqCmdSearch, 1);
  write_reg(AcqRegNcCount, 1);
  write_reg(AcqRegCodeCfg, 32'h0A0A_0000);
  write_reg(AcqRegCtrl, AcqCmdSearch, 1);
  write_reg(AcqRegCodeCfg, 32'h0A0A_0003);
  write_reg(AcqRegCtrl, AcqCmdSearch, 1);
  write_reg(AcqRegCodeCfg, 32'h0A00_0001);
  write_reg(AcqRegCtrl, AcqCmdSearch, 1);
  write_reg(AcqRegCodeCfg, 32'h1110_0001);
  write_reg(AcqRegCtrl, AcqCmdSearch, 1);
  write_reg(AcqRegCodeCfg, 32'h0A11_0001);
  write_reg(AcqRegCtrl, AcqCmdSearch, 1);
  write_reg(AcqRegCodeCfg, 32'h0000_0002);
  write_reg(AcqRegCodeLen, 100);
  write_reg(AcqRegCtrl, AcqCmdSearch, 1);
  write_reg(AcqRegCodeLen, 111);
  write_reg(AcqRegCtrl, AcqCmdSearch, 1);
  status(value);
  results.check(value[1:0] == 0 && !value[4], $sformatf(
                "STATUS 0x%02h after refused commands", value[7:0]));

  // accepted at the edges: C K equal to 4 CAP_LEN, a memory code with L mod 32 of 16
  write_reg(AcqRegCodeLen, 112);
  c = new();
  c.code_len = 112;
  c.src = 2;
  c.mem_base = 'h40;
  c.coh_len = 1200;
  c.nc_count = 1;
  begin
    bit chips[];
    lgn_reg_write_t writes[$];
    chips = new[112];
    foreach (chips[k]) chips[k] = rng.coin(0.5);
    cram.pack('h40, chips, 112, writes);
  end
  search(c, "C K equal to 4 CAP_LEN, L mod 32 of 16", 1);

  // a capture alone leaves SNAP_VALID set, and a search alone is then taken
  source = new();
  source.noise_sigma = 2.0;
  samples_on = 1;
  write_reg(AcqRegCapLen, 256);
  write_reg(AcqRegRate, 183072981);
  write_reg(AcqRegCohLen, 1024);
  write_reg(AcqRegCtrl, AcqCmdCapture);
  status(value);
  results.check(value[1:0] == 1 && !value[4] && !value[6], $sformatf(
                "STATUS 0x%02h in a capture, expected state 1, DONE and SNAP_VALID clear",
                value[7:0]));
  begin
    longint taken;
    wait_idle(256 * 4 * 24 * 8 + 20000, taken);
    status(value);
    results.check(value[1:0] == 0 && value[4] && value[6], $sformatf(
                  "STATUS 0x%02h after a capture alone, expected done and snapshot valid",
                  value[7:0]));
    samples_on = 0;
    write_reg(AcqRegCtrl, AcqCmdSearch);
    wait_idle(c.pass_cycles() + 20000, taken);
    status(value);
    results.check(value[1:0] == 0 && value[4] && value[6], $sformatf(
                  "STATUS 0x%02h after a search of the captured snapshot", value[7:0]));
  end
endtask

// Searches back to back with changing settings, and a capture with a search in one command
task automatic test_back_to_back();
  lgn_code code, memory;
  lgn_acq_echo echoes[$];
  lgn_acq_config c;
  lgn_reg_write_t writes[$];
  code = lgn_ca_codes::make(27, 200);
  memory = lgn_memory_codes::make("m", 224, 0, rng);
  cram.pack('h800, memory.chips, memory.chip_count, writes);
  echoes.push_back(echo(code, 0, 250, 700.0, 0.7));
  echoes.push_back(echo(memory, 0, 17, -1100.0, 0.8));
  synth_snapshot(model, echoes, 1.5, 6144, rng);
  load_snapshot(1536);
  for (int k = 0; k < 4; k++) begin
    if (k % 2 == 0) c = lfsr_config(code, 1024 + 512 * k, 1 + k);
    else begin
      c = new();
      c.code_len = 224;
      c.src = 2;
      c.mem_base = 'h800;
      c.coh_len = 1536;
      c.nc_count = k;
    end
    c.center_bins(5 + k, 400.0);
    c.sq_shift = k;
    search(c, $sformatf("back to back %0d", k), k == 3);
  end
endtask

// Full GPS C/A search: 2,046 cells, 21 bins, ten noncoherent 1 ms sums
task automatic test_full_ca();
  lgn_code code;
  lgn_acq_echo echoes[$];
  lgn_acq_config c;
  logic [31:0] cycles;
  code = lgn_ca_codes::make(17, 1023);
  echoes.push_back(echo(code, 0, 1555, 2250.0, 0.4));
  synth_snapshot(model, echoes, 2.0, 20460, rng);
  load_snapshot(5115);
  c = lfsr_config(code, 2046, 10);
  c.center_bins(21, 500.0);
  search(c, "full GPS C/A search");
  read_reg(AcqRegSearchCycles, cycles);
  $display("full GPS C/A search: %0d cycles (%0.2f ms at 384 MHz)", cycles,
           real'(cycles) / 384.0e3);
  results.check(model.result.peak_cell == 1555 && model.result.peak_bin inside {14, 15},
                $sformatf("scenario: the model misses the signal (%s)", model.describe()));
endtask

// A strong signal and the full 20 ms snapshot in twenty 1 ms sums. The peak cell's sum
// passes 2^32 - 1 and must read as 2^32 - 1, while its half-chip neighbours and the next
// bins stay below, so the peak is found by value and not by the tie rule.
task automatic test_saturation();
  lgn_code code;
  lgn_acq_echo echoes[$];
  lgn_acq_config c;
  int unsigned saturated;
  code = lgn_ca_codes::make(24, 1023);
  echoes.push_back(echo(code, 0, 1301, 500.0, 1.2));
  synth_snapshot(model, echoes, 1.0, 40920, rng);
  load_snapshot(10230);
  c = lfsr_config(code, 2046, 20);
  c.center_bins(5, 500.0);
  search(c, "saturated peak");

  saturated = 0;
  for (int b = 0; b < 5; b++)
  for (int unsigned n = 0; n < c.cells(); n++)
  if (model.grid_value(b, n) == 32'hFFFF_FFFF) saturated++;
  results.check(model.result.peak == 32'hFFFF_FFFF && saturated == 1 &&
                model.result.peak_cell == 1301 && model.result.peak_bin == 3 &&
                model.result.pass, $sformatf(
                "scenario: %0d saturated cells, the model gives %s", saturated, model.describe()));
endtask

task automatic run_test(string name);
  case (name)
    "acq_lanes": test_lanes();
    "acq_bins": test_bins();
    "acq_wrap": test_wrap();
    "acq_ratio": test_ratio();
    "acq_memory": test_memory();
    "acq_capture": test_capture();
    "acq_abort": test_abort();
    "acq_errors": test_errors();
    "acq_back_to_back": test_back_to_back();
    "acq_full_ca": test_full_ca();
    "acq_saturation": test_saturation();
    default: results.fail($sformatf("no test named %s", name));
  endcase
endtask
