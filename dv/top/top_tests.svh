// Top-level tests, included in tb_top

localparam real IfL1 = 0.0416;
localparam real IfL5 = -0.0312;
localparam real Cn0 = 56.0;
localparam real NoiseSigma = 1.0;
localparam real QuantScale = 2.0;

// Reset, band IFs and the reset setting of input conditioning, which passes samples
// through; strobes start last unless the test sets up conditioning first
task automatic bring_up(bit strobes = 1);
  apply_reset();
  repeat (3) @(posedge clk);
  index_offset = front_end.count;
  raw_count = front_end.count;
  model_count = front_end.count;
  foreach (front_end.band[b]) begin
    front_end.band[b].noise_sigma = NoiseSigma;
    front_end.band[b].scale = QuantScale;
  end
  set_if(0, IfL1);
  set_if(1, IfL5);
  host.read_expect(RegionInputCond + 20'h000, 0);
  host.read_expect(RegionInputCond + 20'h008, 16);
  host.read_expect(RegionInputCond + 20'h800, 0);
  host.read_expect(RegionInputCond + 20'h808, 16);
  if (strobes) start_strobes();
endtask

// Conditioning registers are written only while no strobe comes, so that the model
// knows exactly which sample is the first to use them
task automatic configure_conditioning(
    int band, bit dc_en, bit mag_en, bit pow_en, int unsigned dc_shift, int unsigned gain,
    int unsigned blank_mag, int unsigned blank_pow, int unsigned blank_hold);
  logic [19:0] base;
  lgn_cond_model m;
  results.check(!strobes_on, "conditioning written while strobes run");
  base = RegionInputCond + 20'(band * 'h800);
  m = conditioning[band];
  m.dc_en = dc_en;
  m.mag_en = mag_en;
  m.pow_en = pow_en;
  m.dc_shift = dc_shift;
  m.gain = gain;
  m.blank_mag = blank_mag;
  m.blank_pow = blank_pow;
  m.blank_hold = blank_hold;
  host.write_ok(base + 20'h00, {29'd0, pow_en, mag_en, dc_en});
  host.write_ok(base + 20'h04, dc_shift);
  host.write_ok(base + 20'h08, gain);
  host.write_ok(base + 20'h10, blank_mag);
  host.write_ok(base + 20'h14, blank_pow);
  host.write_ok(base + 20'h18, blank_hold);
endtask

function automatic real amplitude_for(real cn0_dbhz);
  return NoiseSigma * $sqrt(2.0 * $pow(10.0, cn0_dbhz / 10.0) / LgnSampleRate);
endfunction

function automatic real if_of(int band);
  return (band == 0) ? IfL1 : IfL5;
endfunction

function automatic real epoch_samples(int band, int unsigned chips);
  return real'(chips) * LgnSampleRate / lgn_band_info::chip_hz[band];
endfunction

function automatic lgn_signal add_signal(string name, int band, lgn_code data, lgn_code pilot,
                                         real doppler_hz, real code_phase, real cn0_dbhz);
  lgn_signal s;
  s = lgn_scenario::make_signal(name, band, data, pilot, if_of(band), doppler_hz, code_phase,
                                amplitude_for(cn0_dbhz));
  s.carrier_phase = rng.uniform();
  front_end.band[band].signals.push_back(s);
  return s;
endfunction

// Channel following `s` from `start_index`
function automatic lgn_chan_setup follow(lgn_signal s, int chan, longint start_index,
                                         int unsigned early = 4, int unsigned very_early = 8);
  return lgn_scenario::follow(s, chan, start_index, index_offset, front_end.count, if_word[s.band],
                              early, very_early);
endfunction

// Signal phase placed so that the prompt is at `prompt_chip` on sample `start_index`
function automatic void place_signal(lgn_signal s, longint start_index, real prompt_chip);
  real ahead;
  real period;
  ahead = s.code_phase_ahead(start_index + index_offset - front_end.count) - s.code_phase;
  period = real'(s.data != null ? s.data.chip_count : s.pilot.chip_count) * 1000.0;
  s.code_phase = prompt_chip - ahead;
  while (s.code_phase < 0.0) s.code_phase += period;
endfunction

function automatic real mean_prompt(int c);
  return (prompt_count[c] == 0) ? 0.0 : prompt_sum[c] / prompt_count[c];
endfunction

// Prompt of a channel on the signal must stand well above the noise floor
task automatic check_tracking_power(int c, real cn0_dbhz, real epoch_len);
  real expected;
  expected = amplitude_for(cn0_dbhz) * QuantScale * 6.9 * epoch_len * 0.5;
  results.check(mean_prompt(c) > expected, $sformatf(
                "chan %0d: mean prompt %0.0f below %0.0f over %0d dumps",
                c,
                mean_prompt(
                    c
                ),
                expected,
                prompt_count[c]
                ));
endtask

task automatic check_dump_count(int c, int unsigned minimum);
  results.check(dumps_matched[c] >= minimum, $sformatf(
                "chan %0d: %0d dumps compared, expected at least %0d", c, dumps_matched[c], minimum
                ));
endtask

task automatic check_status(int c, int unsigned state, gen_t gen);
  logic [31:0] status;
  read_status(c, status);
  results.check(status[1:0] == 2'(state) && status[7:4] == gen, $sformatf(
                "chan %0d: STATUS 0x%08h, expected state %0d gen %0d", c, status, state, gen));
endtask

// STATUS snapshots of a running channel, each checked later against the model's
// states around the sample of the read
typedef struct {
  int chan;
  logic [31:0] words[8];
} snapshot_t;
snapshot_t snapshots[$];

task automatic take_snapshot(int c);
  snapshot_t snap;
  logic [19:0] base;
  base = RegionChannel + 20'(c * 'h100);
  snap.chan = c;
  models[c].history_from = raw_count - index_offset - 64;
  models[c].history_to = raw_count - index_offset + 2000;
  for (int k = 0; k < 8; k++) host.read_ok(base + 20'hA0 + 20'(4 * k), snap.words[k]);
  snapshots.push_back(snap);
endtask

function automatic bit snapshot_matches(snapshot_t snap, lgn_chan_state_t state);
  logic [63:0] freq;
  freq = 64'(state.freq);
  return snap.words[1] == {2'd0, 14'(state.code_pos >> 48), 16'(state.epoch_ve)} &&
      snap.words[2] == 32'(state.code_pos >> 16) && snap.words[3] == 32'(state.cycles) &&
      snap.words[4] == 32'(state.theta >> 16) && snap.words[5] == freq[31:0] &&
      snap.words[6][15:0] == freq[47:32] &&
      snap.words[7] == {6'd0, 10'(state.sec_pilot), 6'd0, 10'(state.sec_data)};
endfunction

task automatic check_snapshots();
  foreach (snapshots[k]) begin
    bit found;
    lgn_chan_model m;
    m = models[snapshots[k].chan];
    found = 0;
    foreach (m.history[h]) if (snapshot_matches(snapshots[k], m.history[h])) found = 1;
    results.check(found, $sformatf(
                  "chan %0d: snapshot %0d (CODE_POS 0x%08h CARR_PHASE 0x%08h) matches no sample state",
                  snapshots[k].chan,
                  k,
                  snapshots[k].words[1],
                  snapshots[k].words[4]
                  ));
  end
endtask

// One channel with host-set frequencies
task automatic test_open_loop();
  lgn_code code;
  lgn_signal s;
  lgn_chan_setup setup;
  longint start;
  real epoch_len;
  bring_up();
  code = lgn_ca_codes::make(3, 63);
  s = add_signal("g03", 0, code, null, 1200.0, 20.7, Cn0);
  start = future_index(300);
  setup = follow(s, 13, start);
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  configure(setup);
  start_channel(setup);
  check_status(13, 1, 1);
  epoch_len = epoch_samples(0, 63);
  wait_index(start + longint'(2.3 * epoch_len));
  take_snapshot(13);
  wait_index(start + longint'(4.1 * epoch_len));
  take_snapshot(13);
  wait_index(start + longint'(8.5 * epoch_len));
  feed_models(raw_count - 1);
  check_snapshots();
  check_status(13, 2, 1);
  begin
    longint first, last;
    logic [31:0] low, high;
    first = raw_count - index_offset;
    host.read_ok(20'h020, low);
    host.read_ok(20'h024, high);
    last = raw_count - index_offset;
    // A sample reaches the bus 15 cycles after its strobe (14 in conditioning), and
    // raw_count steps as the strobe is driven, so the index trails it by up to three.
    // Whether the read sees raw_count before or after the strobe of its edge varies
    // between simulators.
    results.check({high, low} >= first - 3 && {high, low} <= last, $sformatf(
                  "SAMPLE_INDEX %0d outside %0d to %0d", {high, low}, first, last));
  end
  check_dump_count(13, 7);
  check_tracking_power(13, Cn0, epoch_len);
endtask

// 64 channels on mixed bands and code sources
task automatic test_64_channels();
  lgn_code codes[6][2];
  lgn_signal signals[6];
  lgn_chan_setup setups[NumChannels];
  lgn_code e1_data, e1_pilot, l5_data, l5_pilot;
  longint start;
  int unsigned mem_base[6][2];
  int unsigned sec_base[6][2];
  bring_up();

  // signals: two C/A, one E1 style, one absent C/A, two L5 style
  codes[0][0] = lgn_ca_codes::make(1, 63);
  codes[1][0] = lgn_ca_codes::make(2, 63);
  e1_data = lgn_memory_codes::make("e1b", 63, 1, rng);
  e1_pilot = lgn_memory_codes::make("e1c", 63, 1, rng);
  e1_pilot.set_secondary(25, 25'b0011100000001010110110010);
  codes[2][0] = e1_data;
  codes[2][1] = e1_pilot;
  codes[3][0] = lgn_ca_codes::make(9, 63);
  l5_data = lgn_l5_codes::make("i5", 'h1A2B, 255, 200);
  l5_data.set_secondary(10, 10'b0000110101);
  l5_pilot = lgn_l5_codes::make("q5", 'h0C3D, 255, 200);
  l5_pilot.set_secondary(20, 20'b00000100110101001110);
  codes[4][0] = l5_data;
  codes[4][1] = l5_pilot;
  codes[5][0] = lgn_l5_codes::make("i5b", 'h1111, 255, 200);
  foreach (mem_base[k]) begin
    mem_base[k] = '{0, 0};
    sec_base[k] = '{0, 0};
  end
  mem_base[2] = '{'h100, 'h110};
  sec_base[2] = '{0, 'h120};
  sec_base[4] = '{'h130, 'h134};
  load_code(e1_data, 'h100);
  load_code(e1_pilot, 'h110);
  load_secondary(e1_pilot, 'h120);
  load_secondary(l5_data, 'h130);
  load_secondary(l5_pilot, 'h134);

  signals[0] = add_signal("g01", 0, codes[0][0], null, 2100.0, 5.2, Cn0);
  signals[1] = add_signal("g02", 0, codes[1][0], null, -3300.0, 41.9, Cn0);
  signals[2] = add_signal("e1", 0, e1_data, e1_pilot, 750.0, 12.25, Cn0);
  signals[3] = lgn_scenario::make_signal("g09", 0, codes[3][0], null, IfL1, 0.0, 0.0, 0.0);
  signals[4] = add_signal("l5", 1, l5_data, l5_pilot, -1400.0, 100.6, Cn0);
  signals[5] = add_signal("l5b", 1, codes[5][0], null, 2800.0, 33.3, Cn0);
  begin
    lgn_cw_tone tone;
    tone = new();
    tone.freq_cps = IfL1 + 5000.0 / LgnSampleRate;
    tone.amplitude = 0.5;
    tone.phase = 0.0;
    front_end.band[0].tones.push_back(tone);
  end

  // two passes: configure every channel, then start them all
  start = future_index(6000);
  for (int c = 0; c < NumChannels; c++) begin
    int k;
    int unsigned d;
    k = c % 6;
    d = 1 + c % 4;
    setups[c] = follow(signals[k], c, start + 41 * c, d, d + c % 5);
    lgn_scenario::set_comp(setups[c].comp[0], codes[k][0], mem_base[k][0], sec_base[k][0]);
    lgn_scenario::set_comp(setups[c].comp[1], codes[k][1], mem_base[k][1], sec_base[k][1]);
    setups[c].comp[0].sec_index = c % 7;
    setups[c].comp[1].sec_index = c % 11;
    setups[c].compute_start_states();
    configure(setups[c]);
  end
  for (int c = 0; c < NumChannels; c++) start_channel(setups[c]);
  results.check(raw_count - index_offset < start, "channels were started after their start index");
  wait_index(start + 41 * NumChannels + longint'(3.2 * epoch_samples(0, 63)));
  for (int c = 0; c < NumChannels; c++) begin
    check_dump_count(c, (c % 6 >= 4) ? 5 : 2);
    if (c % 6 != 3) check_tracking_power(c, Cn0, epoch_samples(c % 6 >= 4, c % 6 >= 4 ? 255 : 63));
  end
endtask

// Starts at nonzero chips with register states computed here, and one aligned start
task automatic test_start_chip();
  lgn_code l5_code, ca_code, ca_aligned;
  lgn_signal l5, ca, aligned;
  lgn_chan_setup setup_l5, setup_ca, setup_aligned;
  longint start;
  bring_up();
  l5_code = lgn_l5_codes::make("i5", 'h0ACE, 1023, 800);
  ca_code = lgn_ca_codes::make(17, 127);
  ca_aligned = lgn_ca_codes::make(23, 63);
  l5 = add_signal("i5", 1, l5_code, null, 900.0, 0.0, Cn0);
  ca = add_signal("g17", 0, ca_code, null, -600.0, 0.0, Cn0);
  aligned = add_signal("g23", 0, ca_aligned, null, 0.0, 0.0, Cn0);
  start = future_index(400);
  place_signal(l5, start, 613.4);
  place_signal(ca, start, 77.8);
  place_signal(aligned, start, 0.0);

  setup_l5 = follow(l5, 44, start);
  setup_ca = follow(ca, 9, start + 3);
  setup_aligned = follow(aligned, 2, start);
  lgn_scenario::set_comp(setup_l5.comp[0], l5_code, 0, 0);
  lgn_scenario::set_comp(setup_ca.comp[0], ca_code, 0, 0);
  lgn_scenario::set_comp(setup_aligned.comp[0], ca_aligned, 0, 0);
  // prompt exactly on chip 0 of an epoch: the first dump is a whole epoch
  setup_aligned.chip = setup_aligned.very_early / 8;
  setup_aligned.code_frac = 0;
  setup_l5.compute_start_states();
  setup_ca.compute_start_states();
  setup_aligned.compute_start_states();
  results.check(
      setup_l5.comp[0].start_state_a != setup_l5.comp[0].init_a &&
                setup_l5.comp[0].start_count_a == setup_l5.chip,
      "start states for the L5 channel were not computed");
  configure(setup_l5);
  configure(setup_ca);
  configure(setup_aligned);
  start_channel(setup_l5);
  start_channel(setup_ca);
  start_channel(setup_aligned);
  wait_index(start + longint'(2.6 * epoch_samples(0, 127)));
  check_dump_count(44, 3);
  check_dump_count(9, 2);
  check_dump_count(2, 4);
  check_tracking_power(44, Cn0, epoch_samples(1, 1023));
  check_tracking_power(9, Cn0, epoch_samples(0, 127));
  check_tracking_power(2, Cn0, epoch_samples(0, 63));
endtask

// Stop and restart in mid-epoch, start while running, start with stop, stop while idle
task automatic test_stop_restart();
  lgn_code code;
  lgn_signal s;
  lgn_chan_setup setup;
  longint start;
  real epoch_len;
  int c;
  c = 20;
  bring_up();
  code = lgn_ca_codes::make(6, 63);
  s = add_signal("g06", 0, code, null, 400.0, 0.0, Cn0);
  epoch_len = epoch_samples(0, 63);

  // aligned start, stop half way through the second epoch
  start = future_index(300);
  place_signal(s, start, 0.0);
  setup = follow(s, c, start);
  setup.chip = 1;
  setup.code_frac = 0;
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  configure(setup);
  start_channel(setup);
  wait_index(start + longint'(1.5 * epoch_len));
  stop_channel(c);
  check_status(c, 0, 2);
  wait_index(start + longint'(3.2 * epoch_len));
  check_dump_count(c, 1);

  // restart on a later epoch start
  start = start + longint'(4.0 * epoch_len);
  setup = follow(s, c, start);
  setup.chip = 1;
  setup.code_frac = 0;
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  configure(setup);
  start_channel(setup);
  wait_index(start + longint'(2.5 * epoch_len));
  check_status(c, 2, 3);
  begin
    logic [1:0] resp;
    host.write(setup.base() + 20'h04, 32'd127, resp);
    results.check(resp == AxiSlvErr, $sformatf("CODE_LEN written while running answered %0d", resp
                  ));
    host.read_expect(setup.base() + 20'h04, 32'd63);
  end

  // start while running: the interrupted epoch gives no dump
  setup = follow(s, c, start + longint'(4.0 * epoch_len));
  setup.start_index = start + longint'(4.0 * epoch_len);
  setup.chip = 1;
  setup.code_frac = 0;
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  setup.start_writes(restart_writes);
  host.write_list(restart_writes);
  restart_writes.delete();
  start_channel(setup);
  check_status(c, 1, 4);
  wait_index(start + longint'(5.5 * epoch_len));

  // start and stop in one write act as a start
  start = start + longint'(7.0 * epoch_len);
  setup = follow(s, c, start);
  setup.chip = 1;
  setup.code_frac = 0;
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  setup.start_writes(restart_writes);
  host.write_list(restart_writes);
  restart_writes.delete();
  start_channel(setup, 32'h3);
  check_status(c, 1, 5);
  wait_index(start + longint'(2.5 * epoch_len));
  stop_channel(c);

  // a stop of an idle channel still counts a generation
  stop_channel(c);
  check_status(c, 0, 7);
  start = future_index(200);
  place_signal(s, start, 0.0);
  setup = follow(s, c, start);
  setup.chip = 1;
  setup.code_frac = 0;
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  configure(setup);
  start_channel(setup);
  wait_index(start + longint'(2.5 * epoch_len));
  check_status(c, 2, 8);
  check_dump_count(c, 8);
endtask

// Host code RAM writes while two channels read their memory codes
task automatic test_cram_write();
  lgn_code code_a, code_b, code_new;
  lgn_signal sa, sb;
  lgn_chan_setup setup_a, setup_b;
  lgn_reg_write_t same_writes[$];
  lgn_reg_write_t new_writes [$];
  longint start, written;
  real epoch_len;
  bring_up();
  code_a   = lgn_memory_codes::make("ma", 63, 0, rng);
  code_b   = lgn_memory_codes::make("mb", 63, 1, rng);
  code_new = lgn_memory_codes::make("mn", 63, 0, rng);
  load_code(code_a, 'h200);
  load_code(code_b, 'h210);
  sa = add_signal("ma", 0, code_a, null, 300.0, 8.1, Cn0);
  sb = add_signal("mb", 0, code_b, null, -700.0, 30.6, Cn0);
  epoch_len = epoch_samples(0, 63);
  start = future_index(300);
  setup_a = follow(sa, 30, start);
  setup_b = follow(sb, 31, start + 5);
  lgn_scenario::set_comp(setup_a.comp[0], code_a, 'h200, 0);
  lgn_scenario::set_comp(setup_b.comp[0], code_b, 'h210, 0);
  configure(setup_a);
  configure(setup_b);
  start_channel(setup_a);
  start_channel(setup_b);

  // rewrite both codes with their own words for three epochs: dumps stay exact
  cram.pack('h200, code_a.chips, 63, same_writes);
  cram.pack('h210, code_b.chips, 63, same_writes);
  while (raw_count - index_offset < start + longint'(3.0 * epoch_len)) begin
    host.write_list(same_writes);
    host.read_expect(RegionCodeRam + 20'(4 * 'h211), cram.words['h211]);
  end

  // a new code for channel 30: old words before the write, new words two epochs after
  cram.pack('h200, code_new.chips, 63, new_writes);
  host.write_list(new_writes);
  written = raw_count - index_offset;
  header_only_from[30] = written - longint'(epoch_len);
  header_only_to[30] = written + longint'(2.0 * epoch_len);
  swap_chips = new[63];
  foreach (swap_chips[k]) swap_chips[k] = code_new.chips[k];
  swap_comp  = 0;
  swap_index = written;
  swap_chan  = 30;
  wait_index(written + longint'(5.5 * epoch_len));
  check_dump_count(30, 7);
  check_dump_count(31, 7);
endtask

// DC removal and pulse blanking in front of the channels
task automatic test_blank_dc();
  lgn_code l1_code, l5_code;
  lgn_signal l1, l5;
  lgn_chan_setup setup_l1, setup_l5;
  longint start, blank_before;
  logic [31:0] value;
  bring_up(0);
  // fast DC corner, magnitude blanking on L1 and power blanking on L5
  configure_conditioning(0, 1, 1, 0, 6, 20, 150, 0, 6);
  configure_conditioning(1, 1, 0, 1, 7, 16, 0, 60000, 4);
  foreach (front_end.band[b]) begin
    front_end.band[b].dc_i = (b == 0) ? 1.1 : -0.8;
    front_end.band[b].dc_q = (b == 0) ? -0.6 : 0.9;
    front_end.band[b].pulse_first = 700;
    front_end.band[b].pulse_period = 997;
    front_end.band[b].pulse_width = 12;
    front_end.band[b].pulse_amplitude = 2.5;
  end
  start_strobes();

  l1_code = lgn_ca_codes::make(14, 63);
  l5_code = lgn_l5_codes::make("i5", 'h0777, 255, 180);
  l1 = add_signal("g14", 0, l1_code, null, 1600.0, 9.4, Cn0);
  l5 = add_signal("i5", 1, l5_code, null, -2200.0, 77.7, Cn0);
  start = future_index(300);
  setup_l1 = follow(l1, 16, start);
  setup_l5 = follow(l5, 61, start + 11);
  lgn_scenario::set_comp(setup_l1.comp[0], l1_code, 0, 0);
  lgn_scenario::set_comp(setup_l5.comp[0], l5_code, 0, 0);
  setup_l1.compute_start_states();
  setup_l5.compute_start_states();
  configure(setup_l1);
  configure(setup_l5);
  start_channel(setup_l1);
  start_channel(setup_l5);
  wait_index(start + longint'(4.5 * epoch_samples(0, 63)));

  // stop the strobes so that the counters and estimates belong to a known sample
  strobes_on = 0;
  repeat (40) @(posedge clk);
  feed_models(raw_count);
  for (int b = 0; b < LgnNumBands; b++) begin
    logic [19:0] base;
    base = RegionInputCond + 20'(b * 'h800);
    host.read_expect(base + 20'h1C, 32'(conditioning[b].blank_count));
    host.read_expect(base + 20'h50, 32'(conditioning[b].dc[0]));
    host.read_expect(base + 20'h54, 32'(conditioning[b].dc[1]));
    results.check(conditioning[b].blank_count > 12 * (raw_count - index_offset - 700) / 997,
                  $sformatf("band %0d: only %0d samples blanked", b, conditioning[b].blank_count));
  end
  // the estimate has settled near the offset in raw LSBs; the window allows for about
  // five standard deviations of the estimate at this corner with the noise of the test
  results.check(
      conditioning[0].dc[0] > longint'(0.6 * 1.1 * QuantScale * 65536.0) &&
                conditioning[0].dc[0] < longint'(1.4 * 1.1 * QuantScale * 65536.0),
      $sformatf("L1 DC estimate %0d", conditioning[0].dc[0]));
  host.write_ok(RegionInputCond + 20'h1C, 32'h1);
  host.read_expect(RegionInputCond + 20'h1C, 0);
  start_strobes();
  wait_samples(400);
  check_dump_count(16, 4);
  check_dump_count(61, 10);
  check_tracking_power(16, Cn0, epoch_samples(0, 63));
endtask

// Every channel reads memory codes on both components at the L5 chip rate while the
// host keeps writing another region of the code RAM, so refills meet at the arbiter
task automatic test_cram_stress();
  lgn_code data[8], pilot[8];
  lgn_signal signals[8];
  lgn_chan_setup setup;
  lgn_reg_write_t noise_writes[$];
  bit filler[];
  longint start;
  int unsigned writes_done;
  bring_up();
  for (int k = 0; k < 8; k++) begin
    data[k]  = lgn_memory_codes::make($sformatf("d%0d", k), 255, k % 2, rng);
    pilot[k] = lgn_memory_codes::make($sformatf("p%0d", k), 255, 0, rng);
    pilot[k].set_secondary(20, 20'b00000100110101001110);
    load_code(data[k], 'h800 + 32 * k);
    load_code(pilot[k], 'h810 + 32 * k);
    load_secondary(pilot[k], 'h818 + 32 * k);
    signals[k] = add_signal($sformatf("m%0d", k), 1, data[k], pilot[k], 400.0 * k - 1500.0,
                            31.0 * k + 0.4, Cn0);
  end
  start = future_index(6000);
  for (int c = 0; c < NumChannels; c++) begin
    int k;
    k = c % 8;
    setup = follow(signals[k], c, start + 17 * c, 2, 2 + c % 7);
    lgn_scenario::set_comp(setup.comp[0], data[k], 'h800 + 32 * k, 0);
    lgn_scenario::set_comp(setup.comp[1], pilot[k], 'h810 + 32 * k, 'h818 + 32 * k);
    setup.comp[1].sec_index = c % 20;
    configure(setup);
    start_channel(setup);
  end
  results.check(raw_count - index_offset < start, "channels were started after their start index");

  // host writes to words no channel reads, as fast as the bus takes them
  filler = new[32 * 64];
  foreach (filler[k]) filler[k] = rng.coin(0.5);
  cram.pack('h2000, filler, 32 * 64, noise_writes);
  writes_done = 0;
  while (raw_count - index_offset < start + 64 * 17 + longint'(6.5 * epoch_samples(
      1, 255
  ))) begin
    host.write_ok(noise_writes[writes_done%noise_writes.size()].addr,
                  noise_writes[writes_done%noise_writes.size()].data);
    writes_done++;
  end
  host.read_expect(RegionCodeRam + 20'(4 * 'h2005), cram.words['h2005]);
  for (int c = 0; c < NumChannels; c++) check_dump_count(c, 5);
endtask

// AGC statistics of both bands over several windows, read with the strobes held
task automatic test_agc();
  int unsigned window[2] = '{1000, 777};
  int unsigned thresh[2] = '{3, 5};
  bring_up(0);
  foreach (window[b]) begin
    conditioning[b].agc_window = window[b];
    conditioning[b].agc_thresh = thresh[b];
    host.write_ok(RegionInputCond + 20'(b * 'h800) + 20'h20, window[b]);
    host.write_ok(RegionInputCond + 20'(b * 'h800) + 20'h24, thresh[b]);
  end
  begin
    lgn_cw_tone tone;
    tone = new();
    tone.freq_cps = 0.013;
    tone.amplitude = 2.0;
    tone.phase = 0.0;
    front_end.band[0].tones.push_back(tone);
  end
  front_end.band[1].dc_i = 0.7;
  for (int round = 0; round < 3; round++) begin
    start_strobes();
    wait_samples(2100 + 700 * round);
    strobes_on = 0;
    repeat (40) @(posedge clk);
    feed_models(raw_count);
    for (int b = 0; b < LgnNumBands; b++) begin
      logic [19:0] base;
      base = RegionInputCond + 20'(b * 'h800);
      host.read_expect(base + 20'h28, conditioning[b].agc_seq);
      host.read_expect(base + 20'h2C, conditioning[b].agc_above_q);
      for (int k = 0; k < 8; k++)
      host.read_expect(base + 20'h30 + 20'(4 * k), conditioning[b].agc_hist_q[k]);
    end
    results.check(conditioning[0].agc_seq >= 2, "fewer than two AGC windows finished");
  end
endtask

// Strobe early and late: sticky bit, counter and interrupt
task automatic test_strobe_timing();
  logic [31:0] value;
  bring_up();
  wait_samples(50);
  host.read_expect(20'h040, 0);
  host.read_expect(20'h010, 0, 32'h1);
  host.write_ok(20'h014, 32'h1);
  repeat (2) @(posedge clk);
  results.check(irq == 0, "irq_o high with no status bit set");

  strobe_shift = -2;
  wait_samples(20);
  host.read_expect(20'h010, 32'h1, 32'h1);
  host.read_expect(20'h040, 1);
  host.read_expect(20'h018, 32'h1, 32'h1);
  results.check(irq == 1, "irq_o low after a sample timing error");

  strobe_shift = 3;
  wait_samples(20);
  host.read_expect(20'h040, 2);

  // clear: status by W1C, counter by any write
  host.write_ok(20'h010, 32'h1);
  repeat (2) @(posedge clk);
  results.check(irq == 0, "irq_o high after the status bit was cleared");
  host.read_expect(20'h010, 0, 32'h1);
  host.write_ok(20'h040, 32'hFFFF_FFFF);
  host.read_expect(20'h040, 0);

  // disabled source: the bit is set, irq_o stays low
  host.write_ok(20'h014, 32'h0);
  strobe_shift = 8;
  wait_samples(20);
  host.read_expect(20'h010, 32'h1, 32'h1);
  host.read_expect(20'h040, 1);
  host.read_ok(20'h018, value);
  results.check(value[0] == 0, "IRQ_RAW set for a disabled source");
  results.check(irq == 0, "irq_o high for a disabled source");
endtask

// Outputs that must be low while the block is in reset
task automatic check_quiet_in_reset(string when);
  results.check(
      axil.awready == 0 && axil.wready == 0 && axil.arready == 0 && axil.bvalid == 0 &&
                axil.rvalid == 0 && irq == 0 && axi.awvalid == 0 && axi.wvalid == 0 &&
                aid.tready == 0,
      $sformatf("a port accepts or offers a transfer %s", when));
endtask

// Reset in mid-traffic, then an access in the first cycle after reset
task automatic test_reset();
  lgn_code code;
  lgn_signal s;
  lgn_chan_setup setup;
  longint start;
  logic [31:0] value;
  logic [1:0] resp;
  bring_up();
  code = lgn_ca_codes::make(11, 63);
  s = add_signal("g11", 0, code, null, -900.0, 3.3, Cn0);
  start = future_index(300);
  setup = follow(s, 40, start);
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  // dump records keep the record master busy when reset comes
  setup.record_en = 1;
  memory.max_latency = 300;
  setup_ring(32'h1000);
  configure(setup);
  start_channel(setup);
  host.write_ok(20'h014, 32'h1);
  strobe_shift = 2;
  wait_index(start + longint'(1.5 * epoch_samples(0, 63)));

  // register traffic cut by reset
  fork
    begin
      fork
        begin
          forever begin
            host.read(20'h000, value, resp);
            host.write(20'h030, 32'h1234_5678, resp);
          end
        end
        begin
          repeat (rng.range(3, 20)) @(posedge clk);
          #1 rst_n = 0;
        end
      join_any
      disable fork;
    end
  join
  strobes_on = 0;
  host.idle();
  memory.idle();
  @(posedge clk);
  for (int k = 0; k < 6; k++) begin
    check_quiet_in_reset("during reset");
    @(posedge clk);
  end

  // the model side starts again from reset
  feed_models(raw_count);
  cram = new();
  foreach (if_word[b]) if_word[b] = 0;
  reset_models();

  // read and write presented in the first cycle after reset
  host.max_delay = 0;
  @(negedge clk);
  rst_n = 1;
  fork
    host.read_expect(20'h000, 32'h4C47_4E53);
    host.write_ok(20'h014, 32'h0000_0005);
  join
  host.max_delay = 3;
  host.read_expect(20'h014, 32'h0000_0005, 32'h3_FFFF);
  host.read_expect(20'h010, 0);
  host.read_expect(20'h040, 0);
  host.read_expect(20'h030, 0);
  check_status(40, 0, 0);
  host.read_expect(20'h020, 0);
  host.read_expect(20'h024, 0);

  // the block works again after the code RAM and channel are set up afresh
  index_offset = front_end.count;
  raw_count = front_end.count;
  model_count = front_end.count;
  set_if(0, IfL1);
  set_if(1, IfL5);
  start_strobes();
  start = future_index(300);
  setup = follow(s, 40, start);
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  configure(setup);
  start_channel(setup);
  wait_index(start + longint'(3.5 * epoch_samples(0, 63)));
  check_status(40, 2, 1);
  check_dump_count(40, 3);
endtask

// Register map: read-back of RW registers, SLVERR where nothing is mapped, with backpressure
typedef struct {
  logic [19:0] addr;
  logic [31:0] mask;
} rw_reg_t;

task automatic test_reg_random();
  rw_reg_t regs[$];
  logic [31:0] shadow[logic [19:0]];
  logic [19:0] unmapped[$];
  logic [19:0] read_only[$];
  int unsigned cond_offsets[] = '{'h00, 'h04, 'h08, 'h10, 'h14, 'h18, 'h20, 'h24};
  logic [31:0] cond_masks[] = '{
      32'h7,
      32'hF,
      32'hFF,
      32'h7FF,
      32'h7F_FFFF,
      32'hFFFF,
      32'hFF_FFFF,
      32'hF
  };
  int unsigned gain_offsets[] = '{'h00, 'h04, 'h08, 'h0C, 'h10, 'h14, 'h18, 'h1C};
  logic [19:0] busy_addr;
  bit writing;
  int unsigned channel_offsets[] = '{
      'h00,
      'h04,
      'h08,
      'h20,
      'h24,
      'h28,
      'h2C,
      'h30,
      'h34,
      'h38,
      'h3C,
      'h40,
      'h44,
      'h48,
      'h4C,
      'h50,
      'h54,
      'h58,
      'h5C,
      'h60,
      'h64,
      'h68,
      'h6C,
      'h70,
      'h74,
      'h78,
      'h7C,
      'h80,
      'h84,
      'h8C,
      'h90,
      'h94
  };
  logic [31:0] channel_masks[] = '{
      32'h001F_1F13,
      32'h3FFF,
      32'hFF_FFFF,
      32'h1F1F_0013,
      '1,
      '1,
      32'h3FFF,
      32'h3FFF,
      32'h07FF_3FFF,
      '1,
      32'h03FF_3FFF,
      32'h1F1F_0013,
      '1,
      '1,
      32'h3FFF,
      32'h3FFF,
      32'h07FF_3FFF,
      '1,
      32'h03FF_3FFF,
      '1,
      '1,
      '1,
      32'hFFFF,
      '1,
      '1,
      32'hFFFF,
      32'h3FFF,
      '1,
      32'hFFFF,
      32'h03FF_03FF,
      32'h00FF_0F3F,
      '1
  };
  rw_reg_t r;
  bring_up();
  host.max_delay = 6;

  r.addr = 20'h014;
  r.mask = 32'h3_FFFF;
  regs.push_back(r);
  for (int k = 0; k < 4; k++) begin
    r.addr = 20'h030 + 20'(4 * k);
    r.mask = (k % 2 == 0) ? '1 : 32'hFFFF;
    regs.push_back(r);
  end
  foreach (channel_offsets[k]) begin
    for (int unsigned c = 0; c < NumChannels; c += 9) begin
      r.addr = RegionChannel + 20'(c * 'h100 + channel_offsets[k]);
      r.mask = channel_masks[k];
      regs.push_back(r);
    end
  end
  foreach (cond_offsets[k]) begin
    for (int b = 0; b < LgnNumBands; b++) begin
      r.addr = RegionInputCond + 20'(b * 'h800 + cond_offsets[k]);
      r.mask = cond_masks[k];
      regs.push_back(r);
    end
  end
  foreach (gain_offsets[k]) begin
    r.addr = RegionTrackGlobal + 20'(gain_offsets[k]);
    r.mask = (k == 0) ? 32'h0103_33FF : 32'h003F_FFFF;
    regs.push_back(r);
  end
  for (int unsigned c = 0; c < NumChannels; c += 13) begin
    // bit period [20:16] reads 1 when written 0, so it stays out of the comparison
    r.addr = RegionTrackChannel + 20'(c * 'h100);
    r.mask = 32'h1F00_0131;
    regs.push_back(r);
  end
  for (int k = 0; k < 4; k++) begin
    r.addr = RegionCodeRam + 20'(4 * (k * 4099 % 16384));
    r.mask = '1;
    regs.push_back(r);
  end

  // reset values, and code RAM words written first because RAMs are undefined after reset
  foreach (regs[k]) begin
    shadow[regs[k].addr] = 32'h0;
    if (regs[k].addr >= RegionCodeRam) host.write_ok(regs[k].addr, 32'h0);
  end
  shadow[20'h030] = if_word[0][31:0];
  shadow[20'h034] = {16'd0, if_word[0][47:32]};
  shadow[20'h038] = if_word[1][31:0];
  shadow[20'h03C] = {16'd0, if_word[1][47:32]};
  for (int b = 0; b < LgnNumBands; b++) begin
    shadow[RegionInputCond+20'(b*'h800)+20'h04] = 12;
    shadow[RegionInputCond+20'(b*'h800)+20'h08] = 16;
  end
  foreach (regs[k]) host.read_expect(regs[k].addr, shadow[regs[k].addr], regs[k].mask);
  host.read_expect(20'h008, 32'h0000_0240, 32'h0000_0FFF);

  unmapped = '{
      20'h0000C,
      20'h0001C,
      20'h00058,
      20'h00FFC,
      20'h0100C,
      20'h01058,
      20'h017FC,
      20'h0180C,
      20'h03FFC,
      20'h04028,
      20'h0FFFC,
      20'h1000C,
      20'h10098,
      20'h100C0,
      20'h13FFC,
      20'h20014,
      20'h23FFC,
      20'h24000,
      20'h3F000,
      20'h40002,
      20'h4FFF1,
      20'h54000,
      20'hFFFFC
  };
  read_only = '{
      20'h00000,
      20'h00004,
      20'h00018,
      20'h01028,
      20'h0182C,
      20'h100A0,
      20'h13FA4,
      20'h20008,
      20'h20010
  };

  // a writer and a reader at once; the reader never reads what the writer is writing
  writing = 1;
  busy_addr = '1;
  fork
    begin
      for (int k = 0; k < 250; k++) begin
        logic [1:0] resp;
        int pick;
        pick = rng.range(0, 9);
        if (pick < 7) begin
          int j;
          logic [31:0] value;
          j = rng.range(0, regs.size() - 1);
          value = 32'(rng.next());
          busy_addr = regs[j].addr;
          if (reserved_channel_value(regs[j].addr, value)) begin
            host.write(regs[j].addr, value, resp);
            results.check(resp == AxiSlvErr, $sformatf(
                          "reserved value 0x%08h to 0x%05h answered %0d", value, regs[j].addr, resp));
          end else begin
            host.write_ok(regs[j].addr, value);
            shadow[regs[j].addr] = value & regs[j].mask;
          end
          busy_addr = '1;
        end else if (pick < 9) begin
          logic [19:0] addr;
          addr = unmapped[rng.range(0, unmapped.size()-1)];
          host.write(addr, 32'(rng.next()), resp);
          results.check(resp == AxiSlvErr, $sformatf("write to 0x%05h answered %0d", addr, resp));
        end else begin
          logic [19:0] addr;
          addr = read_only[rng.range(0, read_only.size()-1)];
          host.write(addr, 32'hFFFF_FFFF, resp);
          results.check(resp == AxiSlvErr, $sformatf(
                        "write to read-only 0x%05h answered %0d", addr, resp));
        end
      end
      writing = 0;
    end
    begin
      while (writing) begin
        logic [31:0] value;
        logic [1:0] resp;
        int pick;
        pick = rng.range(0, 9);
        if (pick < 7) begin
          int j;
          j = rng.range(0, regs.size() - 1);
          if (regs[j].addr == busy_addr) continue;
          host.read(regs[j].addr, value, resp);
          results.check(resp == AxiOkay && (value & regs[j].mask) == shadow[regs[j].addr],
                        $sformatf(
                        "read 0x%05h gave 0x%08h (%0d), expected 0x%08h",
                        regs[j].addr,
                        value & regs[j].mask,
                        resp,
                        shadow[regs[j].addr]
                        ));
        end else if (pick < 9) begin
          logic [19:0] addr;
          addr = unmapped[rng.range(0, unmapped.size()-1)];
          host.read(addr, value, resp);
          results.check(resp == AxiSlvErr, $sformatf("read of 0x%05h answered %0d", addr, resp));
        end else begin
          host.read_expect(20'h000, 32'h4C47_4E53);
          host.read_expect(20'h004, 32'h0001_0000);
        end
      end
    end
  join

  // everything once more, in order
  foreach (regs[k]) host.read_expect(regs[k].addr, shadow[regs[k].addr], regs[k].mask);
endtask

// A start whose index has passed: START_LATE, interrupt, and the channel starts on a
// sample the testbench cannot know to the cycle, so candidate starts are compared
// Spacings must satisfy 1 <= d <= D <= 16
function automatic bit spacings_in_range(logic [4:0] early, logic [4:0] very_early);
  return early >= 5'd1 && early <= very_early && very_early <= 5'd16;
endfunction

// Band values 2 and 3, code source 3, spacings out of range and code lengths
// below 8 are refused in the channel block
function automatic bit reserved_channel_value(logic [19:0] addr, logic [31:0] value);
  logic [7:0] offset;
  if (addr < RegionChannel || addr >= RegionChannel + 20'h4000) return 1'b0;
  offset = addr[7:0];
  if (offset == 8'h00) return value[1] || !spacings_in_range(value[12:8], value[20:16]);
  if (offset == 8'h04) return value[13:0] < 14'd8;
  if (offset == 8'h20 || offset == 8'h40) return value[1:0] == 2'd3;
  return 1'b0;
endfunction

task automatic test_start_late();
  lgn_code code;
  lgn_signal s;
  lgn_chan_setup setup;
  longint written;
  logic [31:0] status;
  int c;
  c = 50;
  bring_up();
  // Let the sample index pass 500 first, so the start index below lies in the past
  wait_samples(600);
  host.write_ok(20'h014, 32'h8);
  code = lgn_ca_codes::make(19, 63);
  s = add_signal("g19", 0, code, null, 500.0, 44.4, Cn0);
  setup = follow(s, c, future_index(0) - 500);
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  configure(setup);
  generation[c] = generation[c] + 1;
  expected_cmds.push_back(start_cmd(setup, generation[c]));
  candidate_chan = c;
  host.write_ok(setup.base() + 20'h88, 32'h1);
  written = raw_count - index_offset;
  for (longint n = written - 8; n <= written + 24; n++) begin
    lgn_chan_model m;
    lgn_chan_setup late;
    late = new(c);
    late.copy(setup);
    late.start_index = n;
    m = new(c, cram);
    m.if_word = if_word;
    m.arm(late, generation[c]);
    candidates.push_back(m);
  end
  wait_samples(20);
  read_status(c, status);
  results.check(status[1:0] == 2'd2 && status[8] == 1'b1, $sformatf(
                "STATUS 0x%08h after a late start", status));
  host.read_expect(20'h010, 32'h8, 32'h8);
  results.check(irq == 1, "irq_o low after a late start with START_LATE enabled");
  wait_samples(longint'(3.5 * epoch_samples(0, 63)));

endtask

// Host secondary-index corrections on data and pilot
task automatic test_sec_correct();
  lgn_code data, pilot;
  lgn_signal s;
  lgn_chan_setup setup;
  longint start;
  real epoch_len;
  int c;
  c = 37;
  bring_up();
  data  = lgn_memory_codes::make("e1b", 63, 1, rng);
  pilot = lgn_memory_codes::make("e1c", 63, 1, rng);
  pilot.set_secondary(25, 25'b0011100000001010110110010);
  load_code(data, 'h300);
  load_code(pilot, 'h310);
  load_secondary(pilot, 'h320);
  s = add_signal("e1", 0, data, pilot, -1250.0, 5.5, Cn0);
  epoch_len = epoch_samples(0, 63);
  start = future_index(300);
  place_signal(s, start, 0.0);
  setup = follow(s, c, start);
  setup.chip = 1;
  setup.code_frac = 0;
  lgn_scenario::set_comp(setup.comp[0], data, 'h300, 0);
  lgn_scenario::set_comp(setup.comp[1], pilot, 'h310, 'h320);
  setup.comp[1].sec_index = 3;
  configure(setup);
  start_channel(setup);

  // amounts 7 on the pilot and 2 on the data, each in mid-epoch
  wait_index(start + longint'(2.5 * epoch_len));
  host.write_ok(setup.base() + 20'h8C, {6'd0, 10'd7, 6'd0, 10'd2});
  sec_correct(c, 32'h200);
  wait_index(start + longint'(4.5 * epoch_len));
  sec_correct(c, 32'h100);
  wait_index(start + longint'(6.5 * epoch_len));
  sec_correct(c, 32'h300);
  wait_index(start + longint'(8.5 * epoch_len));
  check_dump_count(c, 8);
endtask

task automatic sec_correct(int c, logic [31:0] command);
  lgn_model_action action;
  chan_cmd_t cmd;
  cmd = '0;
  cmd.op = CmdSecCorrect;
  cmd.chan = chan_t'(c);
  cmd.gen = generation[c];
  expected_cmds.push_back(cmd);
  host.write_ok(RegionChannel + 20'(c * 'h100) + 20'h88, command);
  action = new();
  action.index = raw_count - index_offset;
  action.chan = c;
  action.stop = 0;
  action.correct = command[9:8];
  action.amount_data = 2;
  action.amount_pilot = 7;
  model_actions.push_back(action);
endtask


// 64 channels on aligned epochs with a 1-state FLL and a 1-state DLL closed: every dump
// against the model with the updates that tracking sent, updates 80 samples after their
// dump, and the time from the last sample of an epoch to its update
task automatic test_loop_updates();
  lgn_code codes[8];
  lgn_signal signals[8];
  lgn_chan_setup setups[NumChannels];
  longint start;
  real epoch_len, ti, tau;
  logic [31:0] status;
  bring_up();
  expect_updates = 1;
  epoch_len = epoch_samples(0, 63);
  start = future_index(6000);
  for (int k = 0; k < 8; k++) begin
    codes[k] = lgn_ca_codes::make(k + 1, 63);
    signals[k] =
        add_signal($sformatf("g%0d", k + 1), 0, codes[k], null, 700.0 * k - 2500.0, 0.0, Cn0);
    place_signal(signals[k], start, 0.0);
  end

  // staging set: T = 1, FLL-only, 1-state FLL at 40 Hz, 1-state DLL at 2 Hz
  ti  = epoch_len / LgnSampleRate;
  tau = ti / 2.0;
  host.write_ok(RegionTrackGlobal + 20'h000, 32'h0101_1001);
  host.write_ok(RegionTrackGlobal + 20'h010, gain_word(160.0 * ti / (LgnSampleRate * tau)));
  host.write_ok(RegionTrackGlobal + 20'h018, gain_word(2.0 * 8.0 * 0.5 / LgnSampleRate));

  for (int c = 0; c < NumChannels; c++) begin
    int k;
    k = c % 8;
    setups[c] = follow(signals[k], c, start);
    // the loop has to pull in 25 Hz of carrier error
    setups[c].carr_freq += lgn_band_info::word48(25.0 / LgnSampleRate);
    lgn_scenario::set_comp(setups[c].comp[0], codes[k], 0, 0);
    setups[c].compute_start_states();
    configure(setups[c]);
    host.write_ok(RegionTrackChannel + 20'(c * 'h100) + 20'h04, 32'(generation[c] + 1));
  end
  for (int c = 0; c < NumChannels; c++) start_channel(setups[c]);
  results.check(raw_count - index_offset < start, "channels were started after their start index");
  wait_index(start + longint'(6.3 * epoch_len));

  for (int c = 0; c < NumChannels; c += 9) begin
    host.read_ok(RegionTrackChannel + 20'(c * 'h100) + 20'h08, status);
    results.check(status[12] == 1 && status[24] == 1 && status[7:0] == 1, $sformatf(
                  "chan %0d: TRACK_STATUS 0x%08h, expected loop on, running, T 1", c, status));
    host.read_expect(RegionTrackChannel + 20'(c * 'h100) + 20'h10, 32'h0101, LoopStatusBits);
  end
  for (int c = 0; c < NumChannels; c++) check_dump_count(c, 5);
  results.check(updates_seen >= 64 * 5, $sformatf("only %0d updates", updates_seen));
  results.check(
      update_latency_max > 0 && update_latency_max <= 768, $sformatf(
      "an update came %0d cycles after its epoch, the limit is 768 (2 us)", update_latency_max));
endtask

// Accumulators at the 24-bit limits: full-scale constant input, a code without
// transitions on the data and one of all ones on the pilot, and a very slow code
task automatic test_saturation();
  lgn_code zeros, ones;
  lgn_chan_setup setup;
  lgn_reg_write_t writes[$];
  longint start;
  bring_up();
  foreach (front_end.band[b]) begin
    front_end.band[b].noise_sigma = 0.0;
    front_end.band[b].dc_i = -4.5;
    front_end.band[b].dc_q = -4.5;
  end
  zeros = new("zeros");
  zeros.chip_count = 63;
  zeros.chips = new[63];
  ones = new("ones");
  ones.chip_count = 63;
  ones.chips = new[63];
  foreach (zeros.chips[k]) begin
    zeros.chips[k] = 0;
    ones.chips[k]  = 1;
  end
  load_code(zeros, 'h400);
  load_code(ones, 'h410);
  start = future_index(300);
  setup = new(33);
  setup.code_len = 63;
  setup.start_index = start;
  setup.carr_freq = 0;
  // 63 chips in about 180,000 samples, prompt on chip 0 at the start
  setup.code_freq = lgn_band_info::word48(63.0 / 180000.0);
  setup.chip = 1;
  setup.code_frac = 0;
  lgn_scenario::set_comp(setup.comp[0], zeros, 'h400, 0);
  lgn_scenario::set_comp(setup.comp[1], ones, 'h410, 0);
  configure(setup);
  start_channel(setup);
  wait_index(start + 190000);
  check_dump_count(33, 1);
  if (record_expected[33].size() > 0) begin
    epoch_dump_t x;
    x = record_expected[33][0].dump;
    results.check(
        x.acc[TapDataP].i == -24'sd8388608 && x.acc[TapDataP].q == -24'sd8388608 &&
                  x.acc[TapPilotP].i == 24'sd8388607 && x.acc[TapPilotP].q == 24'sd8388607,
        "the saturation case did not reach the 24-bit limits");
  end
endtask

// Every test runs in a process of its own, so that the Verilator model gets one C++
// function per test instead of one function holding all of them
task automatic run_test(string name);
  case (name)
    "top_open_loop": fork test_open_loop(); join
    "top_64_channels": fork test_64_channels(); join
    "top_start_chip": fork test_start_chip(); join
    "top_stop_restart": fork test_stop_restart(); join
    "top_cram_write": fork test_cram_write(); join
    "top_strobe_timing": fork test_strobe_timing(); join
    "top_blank_dc": fork test_blank_dc(); join
    "top_start_late": fork test_start_late(); join
    "top_sec_correct": fork test_sec_correct(); join
    "top_dump_records": fork test_dump_records(); join
    "top_loop_updates": fork test_loop_updates(); join
    "top_saturation": fork test_saturation(); join
    "top_ring_full": fork test_ring_full(); join
    "top_cram_stress": fork test_cram_stress(); join
    "top_chan_random": fork test_chan_random(); join
    "top_agc": fork test_agc(); join
    "top_dma_disable": fork test_dma_disable(); join
    "top_meas_overrun": fork test_meas_overrun(); join
    "top_dma_error": fork test_dma_error(); join
    "top_dma_decerr": fork test_dma_error(AxiDecErr); join
    "top_reset": fork test_reset(); join
    "top_reg_random": fork test_reg_random(); join
    "top_mem_start_late": fork test_mem_start_late(); join
    "top_cmd_epoch_edge": fork test_cmd_epoch_edge(); join
    default: results.fail($sformatf("no test named %s", name));
  endcase
endtask

// Random channel life cycles on eight channels at once, with every command placed
// at least 40 samples away from an epoch end or a start of its channel
lgn_chan_setup running_setup[NumChannels];
bit channel_busy[NumChannels];

function automatic bit safe_sample(int c, longint n);
  lgn_chan_setup s;
  real fc, prompt, first, period, phase;
  s = running_setup[c];
  if (s == null || !channel_busy[c]) return 1;
  if (n < longint'(s.start_index) + 40) return n < longint'(s.start_index) - 40;
  fc = real'(s.code_freq) / 281474976710656.0 +
      real'(s.carr_freq - if_word[s.band]) * real'(s.code_ratio) / 1073741824.0 / 281474976710656.0;
  prompt = real'(s.chip) + real'(s.code_frac) / 281474976710656.0 - real'(s.very_early) / 8.0;
  period = real'(s.code_len) / fc;
  first = (real'(s.code_len) - (prompt - real'(s.code_len) * $floor(prompt / real'(s.code_len)))) /
      fc;
  phase = real'(n - longint'(s.start_index)) - first;
  phase = phase - period * $floor(phase / period);
  return phase > 40.0 && phase < period - 40.0;
endfunction

task automatic wait_safe(int c);
  while (!safe_sample(c, raw_count - index_offset + 6)) @(posedge clk);
endtask

task automatic random_life(int c, lgn_signal s, lgn_code code, int operations);
  lgn_reg_write_t writes[$];
  lgn_rng local_rng;
  local_rng = new(64'h5151 + c);
  for (int op = 0; op < operations; op++) begin
    lgn_chan_setup setup;
    int pick;
    repeat (local_rng.range(6000, 40000)) @(posedge clk);
    pick = local_rng.range(0, 9);
    if (!channel_busy[c]) begin
      setup = follow(s, c, future_index(local_rng.range(60, 600)), 1 + c % 4, 4 + c % 5);
      lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
      setup.compute_start_states();
      configure(setup);
      wait_safe(c);
      if (raw_count - index_offset + 30 >= longint'(setup.start_index)) continue;
      start_channel(setup, (pick < 3) ? 32'h3 : 32'h1);
      running_setup[c] = programmed[c];
      running_setup[c].start_index = setup.start_index;
      channel_busy[c] = 1;
    end else if (pick < 4) begin
      wait_safe(c);
      stop_channel(c);
      channel_busy[c] = 0;
    end else begin
      // a new start while armed or running keeps the configuration, so only the start
      // parameters change and the chip stays the one the start states were made for
      setup = new(c);
      setup.copy(programmed[c]);
      setup.start_index = future_index(local_rng.range(60, 600));
      wait_safe(c);
      setup.start_writes(writes);
      host.write_list(writes);
      writes.delete();
      wait_safe(c);
      if (raw_count - index_offset + 30 >= longint'(setup.start_index)) continue;
      start_channel(setup, (pick < 7) ? 32'h1 : 32'h3);
      running_setup[c] = setup;
    end
    check_generation(c);
  end
  wait_safe(c);
  if (channel_busy[c]) stop_channel(c);
  channel_busy[c] = 0;
endtask

task automatic check_generation(int c);
  logic [31:0] status;
  read_status(c, status);
  results.check(status[7:4] == generation[c], $sformatf(
                "chan %0d: STATUS generation %0d, expected %0d", c, status[7:4], generation[c]));
endtask

task automatic test_chan_random();
  int chans[8] = '{0, 1, 2, 9, 18, 27, 36, 63};
  lgn_code codes[4];
  lgn_signal signals[4];
  bring_up();
  for (int k = 0; k < 4; k++) begin
    codes[k] = lgn_ca_codes::make(20 + k, 63);
    signals[k] =
        add_signal($sformatf("g%0d", 20 + k), 0, codes[k], null, 900.0 * k - 1300.0, 11.0 * k, Cn0);
  end
  foreach (chans[k]) begin
    running_setup[chans[k]] = null;
    channel_busy[chans[k]]  = 0;
  end
  fork
    random_life(chans[0], signals[0], codes[0], 12);
    random_life(chans[1], signals[1], codes[1], 12);
    random_life(chans[2], signals[2], codes[2], 12);
    random_life(chans[3], signals[3], codes[3], 12);
    random_life(chans[4], signals[0], codes[0], 12);
    random_life(chans[5], signals[1], codes[1], 12);
    random_life(chans[6], signals[2], codes[2], 12);
    random_life(chans[7], signals[3], codes[3], 12);
  join
  foreach (chans[k]) check_generation(chans[k]);
endtask

// Memory-code starts of one whole bank. Seven channels start well ahead of their
// START_INDEX, and the last command comes just in time for its START_INDEX while the bank
// still reads the words of the others, so that channel starts late for its words.
task automatic test_mem_start_late();
  lgn_code data[8], pilot[8];
  lgn_signal signals[8];
  lgn_chan_setup setups[8];
  longint start_index[8];
  longint first_start, late_count, limit, mark, lead, halted, applied;
  logic [31:0] status;
  int bank_first, last;
  bank_first = 16;
  last = bank_first + 7;
  bring_up();
  host.max_delay = 0;
  host.write_ok(20'h014, 32'h8);
  for (int k = 0; k < 8; k++) begin
    int unsigned base;
    base = 'h600 + 8 * k;
    data[k]  = lgn_memory_codes::make($sformatf("d%0d", k), 63, k % 2, rng);
    pilot[k] = lgn_memory_codes::make($sformatf("p%0d", k), 63, 0, rng);
    data[k].set_secondary(10, 10'b0000110101 ^ 10'(k));
    pilot[k].set_secondary(25, 25'b0011100000001010110110010);
    load_code(data[k], base);
    load_code(pilot[k], base + 2);
    load_secondary(data[k], base + 4);
    load_secondary(pilot[k], base + 5);
    signals[k] = add_signal($sformatf("m%0d", k), 0, data[k], pilot[k], 500.0 * k - 1800.0,
                            7.0 * k + 0.3, Cn0);
  end

  // the prompt starts one eighth-chip before an epoch end, so the first (partial) dump
  // follows the start within a few samples and gives away the start sample
  for (int k = 0; k < 8; k++) begin
    int unsigned base;
    base = 'h600 + 8 * k;
    setups[k] = follow(signals[k], bank_first + k, future_index(1000));
    lgn_scenario::set_comp(setups[k].comp[0], data[k], base, base + 4);
    lgn_scenario::set_comp(setups[k].comp[1], pilot[k], base + 2, base + 5);
    setups[k].comp[0].sec_index = k;
    setups[k].comp[1].sec_index = 3 * k;
    setups[k].chip = 0;
    setups[k].code_frac = 64'hE000_0000_0000 + 64'(k) * 64'h10_0000_0000;
    configure(setups[k]);
  end

  // a stop of the idle last channel measures where its slot falls after a command
  watch_chan = last;
  mark = future_index(20);
  generation[last] = generation[last] + 1;
  expected_cmds.push_back(stop_cmd(last));
  wait_index(mark);
  host.write_ok(setups[7].base() + 20'h88, 32'h2);
  command_landing(halted, applied);
  model_action_at(last, halted, 1, null, 2'b00, 0, 0);
  lead = applied - 1 - mark;

  // START_INDEX of the seven 40 samples out; the last one's first processed sample is
  // the first whose slot the bus shows after its command
  mark = future_index(60);
  for (int k = 0; k < 8; k++) begin
    lgn_reg_write_t writes[$];
    setups[k].start_index = (k < 7) ? mark + 40 : mark + lead + 1;
    start_index[k] = setups[k].start_index;
    setups[k].add(writes, 'h60, setups[k].start_index[31:0]);
    setups[k].add(writes, 'h64, setups[k].start_index[63:32]);
    host.write_list(writes);
  end
  wait_index(mark - 8);
  for (int k = 0; k < 7; k++) begin
    int c;
    c = bank_first + k;
    generation[c] = generation[c] + 1;
    expected_cmds.push_back(start_cmd(setups[k], generation[c]));
    host.write_ok(setups[k].base() + 20'h88, 32'h1);
  end
  results.check(future_index(0) <= mark, $sformatf(
                "the seven starts ended at %0d, after the mark %0d", future_index(0), mark));
  generation[last] = generation[last] + 1;
  expected_cmds.push_back(start_cmd(setups[7], generation[last]));
  wait_index(mark);
  host.write_ok(setups[7].base() + 20'h88, 32'h1);
  command_landing(halted, applied);
  // the command is in the bank one cycle before the bus shows the slot of START_INDEX - 1
  results.check(applied - 1 == start_index[7] - 1, $sformatf(
                "chan %0d: START_INDEX %0d, but the command was taken before sample %0d",
                last,
                start_index[7],
                applied - 1
                ));
  watch_chan = -1;
  first_start = start_index[7];

  // first dump of each channel, whose index is the start sample plus a fixed count
  limit = future_index(600);
  for (int k = 0; k < 8; k++)
  while (got[bank_first+k].size() == 0 && future_index(0) < limit) @(posedge clk);
  results.check(model_count - index_offset <= first_start, $sformatf(
                "model at %0d passed the first START_INDEX %0d", model_count - index_offset,
                first_start));
  late_count = 0;
  for (int k = 0; k < 8; k++) begin
    int c;
    longint on_time_end, delay;
    lgn_chan_model probe;
    lgn_model_action action;
    logic signed [3:0] quiet[LgnNumBands];
    c = bank_first + k;
    if (got[c].size() == 0) begin
      results.fail($sformatf("chan %0d: no dump within 600 samples of the start", c));
      continue;
    end
    foreach (quiet[b]) quiet[b] = 0;
    probe = new(c, cram);
    probe.if_word = if_word;
    probe.arm(setups[k], generation[c]);
    for (longint n = start_index[k]; probe.expected.size() == 0; n++) probe.process(n, quiet, quiet);
    on_time_end = longint'(probe.expected[0].dump.index);
    delay = longint'(got[c][0].index) - on_time_end;
    $display("chan %0d: START_INDEX %0d, started %0d samples later", c, start_index[k], delay);
    results.check(delay >= 0, $sformatf("chan %0d: started %0d samples before START_INDEX", c,
                                        -delay));
    if (delay > 0) late_count++;
    read_status(c, status);
    results.check(status[1:0] == 2'd2 && status[7:4] == generation[c] &&
                      status[8] == (delay > 0), $sformatf(
                  "chan %0d: STATUS 0x%08h after a start %0d samples after START_INDEX",
                  c,
                  status,
                  delay
                  ));

    // the model starts on the sample the channel took
    action = new();
    action.index = first_start;
    action.chan = c;
    action.stop = 0;
    action.gen = generation[c];
    action.setup = new(c);
    action.setup.copy(setups[k]);
    action.setup.start_index = start_index[k] + delay;
    model_actions.push_back(action);
  end
  results.check(late_count > 0, "no channel of the bank started late");
  results.check(status[8] == 1'b1, $sformatf("chan %0d did not start late", last));
  host.read_expect(20'h010, (late_count > 0) ? 32'h8 : 32'h0, 32'h8);
  results.check(irq == (late_count > 0), "irq_o does not follow START_LATE");
  host.max_delay = 3;
  wait_index(start_index[7] + longint'(3.3 * epoch_samples(0, 63)));
  for (int k = 0; k < 8; k++) check_dump_count(bank_first + k, 4);
endtask

// Command stream and sample bus of one channel, timed in one clock count, so that a test
// can tell on which sample a command took effect
int watch_chan = -1;
longint watch_clock = 0;
longint watch_cmd_cycle[$];
longint watch_slot_cycle[$];
longint watch_slot_index[$];

always @(posedge clk) begin
  watch_clock++;
  if (rst_n && watch_chan >= 0) begin
    if (u_dut.u_core.cmd_valid && u_dut.u_core.cmd.chan == chan_t'(watch_chan))
      watch_cmd_cycle.push_back(watch_clock);
    if (u_dut.u_core.slot_valid && u_dut.u_core.slot == 3'(watch_chan % 8)) begin
      watch_slot_cycle.push_back(watch_clock);
      watch_slot_index.push_back(longint'(u_dut.u_core.sample_bus.index));
      if (watch_slot_cycle.size() > 64) begin
        void'(watch_slot_cycle.pop_front());
        void'(watch_slot_index.pop_front());
      end
    end
  end
end

task automatic skip_command();
  wait (watch_cmd_cycle.size() > 0);
  void'(watch_cmd_cycle.pop_front());
endtask

task automatic first_slot_from(longint from, output longint index);
  forever begin
    foreach (watch_slot_cycle[k])
    if (watch_slot_cycle[k] >= from) begin
      index = watch_slot_index[k];
      return;
    end
    @(posedge clk);
  end
endtask

// With a command on the core's command stream in cycle t, the bank takes it in t + 1 and
// drops the passes it reads from t - 1 to t + 2, which read the bus slots shown from
// t - 3 to t. A start or stop therefore ends processing before the first sample shown
// from t - 3 on. A host correction is seen by the pass of the first sample shown from
// t + 1 on, the sample before `applied`, and is added at the first epoch boundary from there.
task automatic command_landing(output longint halted, output longint applied);
  longint t;
  wait (watch_cmd_cycle.size() > 0);
  t = watch_cmd_cycle.pop_front();
  first_slot_from(t - 3, halted);
  first_slot_from(t + 1, applied);
  applied++;
endtask

function automatic void model_action_at(int c, longint index, bit stop, lgn_chan_setup setup,
                                        bit [1:0] correct, int unsigned amount_data,
                                        int unsigned amount_pilot);
  lgn_model_action action;
  action = new();
  action.index = index;
  action.chan = c;
  action.stop = stop;
  action.gen = generation[c];
  action.setup = setup;
  action.correct = correct;
  action.amount_data = amount_data;
  action.amount_pilot = amount_pilot;
  model_actions.push_back(action);
endfunction

// Starts, stops and secondary corrections of one channel that take effect on the last
// sample of an epoch, the first of the next, and one sample either side
localparam int EdgeEpoch = 128;
localparam int EdgeAmountData = 3;
localparam int EdgeAmountPilot = 11;
int edge_hits[3][4];

function automatic lgn_chan_setup edge_setup(int c, longint start);
  lgn_chan_setup setup;
  setup = new(c);
  setup.code_len = 8;
  setup.early = 4;
  setup.very_early = 8;
  setup.code_ratio = lgn_band_info::code_ratio(0);
  setup.start_index = start;
  // the loop frequency equals the IF, so the code runs at exactly 1/16 chip per sample
  setup.carr_freq = if_word[0];
  setup.code_freq = 64'h1000_0000_0000;
  setup.chip = 1;
  setup.code_frac = 0;
  return setup;
endfunction

// Last sample of epoch `e` of a channel started on an epoch start at `start`
function automatic longint edge_end(longint start, int e);
  return start + longint'(EdgeEpoch) * (e + 1) - 1;
endfunction

// Issues `command` so that it lands on `target`; `lead` is the calibrated count of samples
// from the wait to the landing. Returns the samples the command took effect on.
task automatic edge_write(int c, logic [31:0] command, longint target, longint lead,
                          output longint halted, output longint applied);
  wait_index(target - lead);
  host.write_ok(RegionChannel + 20'(c * 'h100) + 20'h88, command);
  command_landing(halted, applied);
endtask

task automatic edge_record(int kind, longint landed, longint epoch_end);
  longint offset;
  offset = landed - epoch_end;
  if (offset >= -1 && offset <= 2) edge_hits[kind][offset+1]++;
  $display("edge command %0d landed %0d samples from the epoch end", kind, offset);
endtask

task automatic test_cmd_epoch_edge();
  lgn_code data, pilot;
  lgn_chan_setup setup, next;
  longint start, halted, applied, lead_halt, lead_apply;
  int c;
  c = 26;
  bring_up();
  host.max_delay = 0;
  foreach (edge_hits[k, j]) edge_hits[k][j] = 0;

  // 8-chip memory codes with the L5 secondary codes, so that a dump whose secondary bit
  // is not that of its index fails
  data  = lgn_memory_codes::make("ed", 8, 0, rng);
  pilot = lgn_memory_codes::make("ep", 8, 1, rng);
  data.set_secondary(10, 10'b0000110101);
  pilot.set_secondary(20, 20'b00000100110101001110);
  load_code(data, 'h700);
  load_code(pilot, 'h702);
  load_secondary(data, 'h704);
  load_secondary(pilot, 'h706);
  watch_chan = c;

  start = future_index(300);
  setup = edge_setup(c, start);
  lgn_scenario::set_comp(setup.comp[0], data, 'h700, 'h704);
  lgn_scenario::set_comp(setup.comp[1], pilot, 'h702, 'h706);
  setup.comp[1].sec_index = 5;
  configure(setup);
  start_channel(setup);
  skip_command();
  host.write_ok(setup.base() + 20'h8C, {6'd0, 10'(EdgeAmountPilot), 6'd0, 10'(EdgeAmountData)});

  // calibration in mid-epoch: samples from the wait to where the command lands
  begin
    longint mark;
    mark = edge_end(start, 1) - 60;
    expected_cmds.push_back(correct_cmd(c));
    edge_write(c, 32'h100, mark, 0, halted, applied);
    model_action_at(c, applied - 1, 0, null, 2'b01, EdgeAmountData, EdgeAmountPilot);
    lead_halt  = halted - mark;
    lead_apply = applied - mark;
    $display("commands halt %0d and apply %0d samples after the wait", lead_halt, lead_apply);
  end

  // corrections of both components
  for (int k = 0; k < 4; k++) begin
    longint epoch_end;
    epoch_end = edge_end(start, 2 + k);
    expected_cmds.push_back(correct_cmd(c));
    edge_write(c, 32'h300, epoch_end + k - 1, lead_apply, halted, applied);
    model_action_at(c, applied - 1, 0, null, 2'b11, EdgeAmountData, EdgeAmountPilot);
    edge_record(0, applied, epoch_end);
  end

  // restarts of the running channel, each on an epoch start 150 samples ahead
  for (int k = 0; k < 4; k++) begin
    longint epoch_end;
    lgn_reg_write_t writes[$];
    lgn_chan_setup effective;
    epoch_end = (k == 0) ? edge_end(start, 7) : edge_end(start, 2);
    next = edge_setup(c, epoch_end + k - 1 + 150);
    next.start_writes(writes);
    host.write_list(writes);
    effective = new(c);
    effective.copy(programmed[c]);
    effective.start_index = next.start_index;
    generation[c] = generation[c] + 1;
    expected_cmds.push_back(start_cmd(effective, generation[c]));
    edge_write(c, 32'h1, epoch_end + k - 1, lead_halt, halted, applied);
    model_action_at(c, halted, 0, effective, 2'b00, 0, 0);
    edge_record(1, halted, epoch_end);
    check_status(c, 1, generation[c]);
    start = next.start_index;
  end

  // stops, each followed by a start from idle
  for (int k = 0; k < 4; k++) begin
    longint epoch_end;
    lgn_reg_write_t writes[$];
    epoch_end = edge_end(start, 2);
    generation[c] = generation[c] + 1;
    expected_cmds.push_back(stop_cmd(c));
    edge_write(c, 32'h2, epoch_end + k - 1, lead_halt, halted, applied);
    model_action_at(c, halted, 1, null, 2'b00, 0, 0);
    edge_record(2, halted, epoch_end);
    check_status(c, 0, generation[c]);
    start = future_index(200);
    next = edge_setup(c, start);
    next.start_writes(writes);
    host.write_list(writes);
    next.copy(programmed[c]);
    next.start_index = start;
    start_channel(next);
    skip_command();
  end
  wait_index(edge_end(start, 2) + 10);
  check_status(c, 2, generation[c]);
  host.max_delay = 3;
  foreach (edge_hits[k, j])
  results.check(edge_hits[k][j] == 1, $sformatf(
                "%s landed %0d times %0d samples from an epoch end, expected once",
                (k == 0) ? "SEC_CORRECT" : (k == 1) ? "START" : "STOP",
                edge_hits[k][j],
                j - 1
                ));
  check_dump_count(c, 20);
endtask

function automatic chan_cmd_t stop_cmd(int c);
  chan_cmd_t cmd;
  cmd = '0;
  cmd.op = CmdStop;
  cmd.chan = chan_t'(c);
  cmd.gen = generation[c];
  return cmd;
endfunction

function automatic chan_cmd_t correct_cmd(int c);
  chan_cmd_t cmd;
  cmd = '0;
  cmd.op = CmdSecCorrect;
  cmd.chan = chan_t'(c);
  cmd.gen = generation[c];
  return cmd;
endfunction
