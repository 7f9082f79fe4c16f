// Self-test of the front-end model and the channel reference model
module tb_model;
  import lgn_pkg::*;
  import lgn_dv_pkg::*;

  lgn_checker results;

  // Known first ten chips (octal) of the first four C/A codes
  task automatic check_ca_codes();
    int first_chips[4] = '{'o1440, 'o1620, 'o1710, 'o1744};
    for (int prn = 1; prn <= 4; prn++) begin
      lgn_code code;
      bit spec_chips[];
      int head;
      code = lgn_ca_codes::make(prn, 1023);
      head = 0;
      for (int k = 0; k < 10; k++) head = (head << 1) | code.chips[k];
      results.check(head == first_chips[prn-1], $sformatf(
                    "C/A %0d starts with %o, expected %o", prn, head, first_chips[prn-1]));
      code.lfsr.epoch_chips(1023, spec_chips);
      results.check(spec_chips == code.chips, $sformatf(
                    "register form of C/A %0d differs from the phase selector", prn));
    end
  endtask

  // A short cycle of 8190 chips reloads A, so A repeats with that period
  task automatic check_short_cycle();
    lgn_lfsr_code_cfg cfg;
    int unsigned a, b, n, a0, b0, n0;
    cfg = lgn_l5_codes::lfsr_cfg('h0AB5, 8190);
    cfg.state_at(8190, a, b, n);
    results.check(a == cfg.init_a && n == 0, $sformatf(
                  "A after 8190 chips is 0x%04h count %0d", a, n));
    cfg.state_at(100, a0, b0, n0);
    cfg.state_at(8290, a, b, n);
    results.check(a == a0 && n == n0, "A does not repeat after 8190 chips");
    results.check(b != b0, "B repeats after 8190 chips");
  endtask

  // A start at chip k with stepped states must continue the epoch's own chips
  task automatic check_start_states();
    lgn_cram_shadow cram;
    lgn_chan_model model;
    lgn_chan_setup setup;
    lgn_code code;
    cram = new();
    code = lgn_l5_codes::make("l5", 'h1234, 1000, 700);
    setup = new(3);
    setup.code_len = 1000;
    setup.chip = 613;
    lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
    lgn_scenario::set_comp(setup.comp[1], lgn_ca_codes::make(7, 1000), 0, 0);
    setup.compute_start_states();
    model = new(3, cram);
    model.arm(setup, 1);
    model.begin_run();
    for (int c = 0; c < 2; c++) begin
      bit same;
      same = 1;
      for (int k = 613; k < 1000; k++) if (model.first_epoch[c][k] != model.primary[c][k]) same = 0;
      results.check(same, $sformatf("component %0d: chips from the start states differ", c));
    end
  endtask

  // Clean signal followed by a channel: strong prompt, balanced early and late
  task automatic check_correlation(int band, real doppler_hz, bit memory_code, bit boc);
    lgn_front_end front_end;
    lgn_cram_shadow cram;
    lgn_chan_model model;
    lgn_chan_setup setup;
    lgn_code code;
    lgn_signal s;
    lgn_reg_write_t writes[$];
    logic signed [3:0] in_i[LgnNumBands];
    logic signed [3:0] in_q[LgnNumBands];
    longint if_word;
    real if_cps, power_p, power_e, power_l, power_ve, power_vl, power_half, expected;
    int unsigned length;
    int dumps;

    front_end = new(64'h1234_5678 + band);
    cram = new();
    length = (band == 0) ? 63 : 255;
    if (memory_code) begin
      code = lgn_memory_codes::make("mem", length, boc, front_end.rng);
      cram.pack(16, code.chips, length, writes);
    end else if (band == 0) code = lgn_ca_codes::make(5, length);
    else code = lgn_l5_codes::make("l5", 'h0F0F, length, 200);
    if_cps = (band == 0) ? 0.0416 : -0.0312;
    if_word = lgn_band_info::word48(if_cps);
    s = lgn_scenario::make_signal("sv", band, code, null, if_cps, doppler_hz, 17.3, 1.0);
    front_end.band[band].signals.push_back(s);
    front_end.band[band].scale = 5.0;

    setup = lgn_scenario::follow(s, 5, 40, 0, 0, if_word);
    lgn_scenario::set_comp(setup.comp[0], code, 16, 0);
    setup.compute_start_states();
    model = new(5, cram);
    model.if_word[band] = if_word;
    model.arm(setup, 1);

    for (longint n = 0; n < 40 + 8 * length * 48.0e6 / lgn_band_info::chip_hz[band]; n++) begin
      front_end.next(in_i, in_q);
      model.process(n, in_i, in_q);
    end

    dumps = model.expected.size();
    results.check(dumps >= 6, $sformatf("only %0d dumps in eight epochs", dumps));
    power_p = 0;
    power_e = 0;
    power_l = 0;
    power_ve = 0;
    power_vl = 0;
    power_half = 0;
    for (int d = 1; d < dumps; d++) begin
      epoch_dump_t x;
      x = model.expected[d].dump;
      power_ve += $sqrt(real'(x.acc[TapDataVe].i) ** 2 + real'(x.acc[TapDataVe].q) ** 2);
      power_e += $sqrt(real'(x.acc[TapDataE].i) ** 2 + real'(x.acc[TapDataE].q) ** 2);
      power_p += $sqrt(real'(x.acc[TapDataP].i) ** 2 + real'(x.acc[TapDataP].q) ** 2);
      power_l += $sqrt(real'(x.acc[TapDataL].i) ** 2 + real'(x.acc[TapDataL].q) ** 2);
      power_vl += $sqrt(real'(x.acc[TapDataVl].i) ** 2 + real'(x.acc[TapDataVl].q) ** 2);
      power_half += $sqrt(real'(x.acc[TapDataHalf].i) ** 2 + real'(x.acc[TapDataHalf].q) ** 2);
      results.check(x.acc[TapPilotP].i == 0 && x.acc[TapPilotP].q == 0,
                    "a component that is off correlates");
    end
    power_p /= (dumps - 1);
    power_e /= (dumps - 1);
    power_l /= (dumps - 1);
    power_ve /= (dumps - 1);
    power_vl /= (dumps - 1);
    power_half /= (dumps - 1);
    // 5 units at the quantizer and a wipe-off gain of about 7 per sample
    expected = 5.0 * 6.9 * real'(length) * 48.0e6 / lgn_band_info::chip_hz[band];
    $display(
        "band %0d doppler %0.1f memory %0b boc %0b: VE %0.0f E %0.0f P %0.0f L %0.0f VL %0.0f half %0.0f (P about %0.0f)",
        band, doppler_hz, memory_code, boc, power_ve, power_e, power_p, power_l, power_vl,
        power_half, expected);
    results.check(power_p > 0.85 * expected && power_p < 1.1 * expected, $sformatf(
                  "prompt %0.0f, expected about %0.0f", power_p, expected));
    results.check(power_e - power_l < 0.03 * power_p && power_l - power_e < 0.03 * power_p,
                  $sformatf("early %0.0f and late %0.0f differ", power_e, power_l));
    results.check(power_e < power_p && power_ve < power_e,
                  "tap powers do not fall away from the prompt");
    results.check(
        power_half - 0.5 * power_p < 0.05 * power_p && 0.5 * power_p - power_half < 0.05 * power_p,
        $sformatf("half prompt %0.0f is not half of %0.0f", power_half, power_p));
    for (int d = 1; d < dumps; d++)
      results.check(model.expected[d].dump.epoch == EpochW'(model.expected[d-1].dump.epoch + 1),
                    "epochs do not count up by one");
  endtask

  // Reset setting passes every value; gain 32 doubles and clamps; blanking zeroes
  task automatic check_conditioning();
    lgn_cond_model m;
    logic signed [3:0] out_i, out_q;
    m = new();
    for (int x = -8; x < 8; x++) begin
      m.step(4'(x), 4'(-1 - x), out_i, out_q);
      results.check(out_i == 4'(x) && out_q == 4'(-1 - x), $sformatf(
                    "pass-through of %0d gave %0d", x, out_i));
    end
    m.gain = 32;
    m.step(4'sd3, -4'sd5, out_i, out_q);
    results.check(out_i == 4'sd6 && out_q == -4'sd8, $sformatf("gain 32 gave %0d %0d", out_i, out_q
                  ));
    m.gain = 16;
    m.mag_en = 1;
    m.blank_mag = 100;
    m.blank_hold = 2;
    m.step(4'sd7, 4'sd0, out_i, out_q);
    results.check(out_i == 0 && out_q == 0 && m.blank_count == 1, "magnitude 112 not blanked");
    m.step(4'sd1, 4'sd1, out_i, out_q);
    m.step(4'sd1, 4'sd1, out_i, out_q);
    results.check(out_i == 0 && m.blank_count == 3, "hold-off of two samples not kept");
    m.step(4'sd1, 4'sd1, out_i, out_q);
    results.check(out_i == 1 && m.blank_count == 3, "blanking went on after the hold-off");
    // a constant input of 3 leaves about 3 * 2^16 in the estimate
    m = new();
    m.dc_en = 1;
    m.dc_shift = 4;
    for (int k = 0; k < 400; k++) m.step(4'sd3, -4'sd2, out_i, out_q);
    results.check(
        m.dc[0] > 3 * 65536 - 65536 / 8 && m.dc[0] <= 3 * 65536 && out_i == 0 && out_q == 0,
        $sformatf("DC estimate %0d and output %0d after a constant input", m.dc[0], out_i));
  endtask


  // Aiding folds keep the total frequency and rate; dumps carry the aiding state
  task automatic check_aiding_fold();
    lgn_cram_shadow cram;
    lgn_chan_model model;
    lgn_chan_setup setup;
    logic signed [3:0] in_i[LgnNumBands];
    logic signed [3:0] in_q[LgnNumBands];
    aid_terms_t terms;
    longint freq_before, rate_before, loop_before;
    bit stepped;

    cram = new();
    setup = new(9);
    setup.code_len = 50;
    setup.carr_freq = 64'sd123_456_789_012;
    setup.carr_rate = 40_000;
    setup.code_freq = lgn_band_info::word48(1.023e6 / LgnSampleRate);
    model = new(9, cram);
    model.arm(setup, 2);
    in_i[0] = 0;
    in_q[0] = 0;
    in_i[1] = 0;
    in_q[1] = 0;
    for (longint n = 0; n < 100; n++) model.process(n, in_i, in_q);

    // off to on
    terms.on = 1;
    terms.freq = 40'sd987_654_321;
    terms.rate = -32'sd1_000_000;
    freq_before = model.total_freq();
    rate_before = model.total_rate();
    model.take_aid(terms, 2);
    results.check(model.total_freq() == freq_before && model.total_rate() == rate_before,
                  "enable moved the total frequency or rate");
    results.check(model.aid_on && model.aid58 == (64'sd987_654_321 <<< 10), "enable did not load A");
    stepped = 0;
    for (longint n = 100; n < 400; n++) begin
      longint f, r;
      f = model.total_freq();
      r = model.total_rate();
      model.process(n, in_i, in_q);
      if (model.total_freq() != lgn_chan_model::sign_extend((f <<< 10) + r, 58) >>> 10 &&
          model.total_freq() - (f + (r >>> 10)) > 1)
        stepped = 1;
    end
    results.check(!stepped, "aided NCO does not integrate the total rate");
    foreach (model.expected[k]) begin
      if (model.expected[k].dump.index < 100) continue;
      results.check(model.expected[k].dump.aid_on && model.expected[k].dump.aid_rate == -1_000_000,
                    "dump of the aided channel without its aiding state");
    end

    // a second generation's command and an update of the old aiding state do nothing
    loop_before = model.freq_loop;
    terms.on = 0;
    model.take_aid(terms, 3);
    results.check(model.aid_on && model.freq_loop == loop_before, "aiding of another generation taken");

    // on to off
    freq_before = model.total_freq();
    rate_before = model.total_rate();
    model.take_aid(terms, 2);
    results.check(!model.aid_on && model.aid58 == 0 && model.aid_rate == 0 &&
                  model.total_freq() == freq_before && model.total_rate() == rate_before,
                  "disable moved the total frequency or rate");

    // on to on steps the frequency by the change of the term
    terms.on = 1;
    terms.freq = 40'sd1000;
    terms.rate = 0;
    model.take_aid(terms, 2);
    freq_before = model.total_freq();
    terms.freq = 40'sd3000;
    model.take_aid(terms, 2);
    results.check(model.total_freq() == freq_before + 2000, $sformatf(
                  "moving the aiding term stepped f by %0d, expected 2000", model.total_freq() - freq_before));
  endtask

  // L5 scaling and the handover start of the interface's worked example
  task automatic check_handover_rules();
    lgn_cram_shadow cram;
    lgn_chan_model target_model;
    lgn_chan_setup target;
    lgn_handover h;
    lgn_capture cap;
    longint if_l1, if_l5;

    results.check(lgn_aid_units::to_l5(64'sd1 <<< 30) == 801_820_193, "L5 scaling of 2^30");
    results.check(lgn_aid_units::to_l5(-3) == -2, "L5 scaling of -3");
    results.check(lgn_handover::to_l5_rate(-3) == -2, "L5 rate scaling of -3");

    cram = new();
    target = new(12);
    target.band = 1;
    target.code_len = 10230;
    target.code_freq = 64'h1234_5678_9ABC;
    target.comp[0].src = 1;
    target.comp[0].sec_len = 10;
    target.comp[0].sec_index = 4;
    target.comp[1].src = 1;
    target.comp[1].sec_len = 20;
    target.comp[1].sec_index = 9;
    target_model = new(12, cram);
    if_l1 = lgn_band_info::word48(0.0416);
    if_l5 = lgn_band_info::word48(-0.0312);
    h = new(target, target_model, 5);
    h.offset = 40;
    h.bit_sync = 1;
    h.bit_period = 20;
    h.bit_phase = 3;
    h.if_l1 = if_l1;
    h.if_l5 = if_l5;
    cap = new();
    cap.running = 1;
    cap.index = 5000;
    cap.epoch = 1000;
    cap.freq = if_l1 + (64'sd1 <<< 30);
    cap.rate = 1 <<< 30;
    cap.sec_index = '{0, 0};
    cap.sec_sync = '{0, 0};
    h.take(cap);
    results.check(h.phase == 17 && h.start.comp[0].sec_index == 7 &&
                  h.start.comp[1].sec_index == 17, $sformatf(
                  "bit sync example gave p %0d, indices %0d and %0d", h.phase,
                  h.start.comp[0].sec_index, h.start.comp[1].sec_index));
    results.check(h.start.start_index == 5040 && h.start.carr_freq == if_l5 + 801_820_193 &&
                  h.start.carr_rate == 801_820_193 && h.start.chip == 0 &&
                  h.start.code_freq == 64'h1234_5678_9ABC, "handover start parameters");
    results.check(target_model.armed && target_model.gen == 5, "target model not armed");

    // pilot sync comes first, and without sync the target keeps its own indices
    h = new(target, target_model, 6);
    h.epoch_length = 4;
    h.skip = 1;
    cap.sec_sync = '{1, 1};
    cap.sec_index = '{3, 11};
    h.take(cap);
    results.check(h.phase == 11 && h.start.comp[0].sec_index == 5 &&
                  h.start.comp[1].sec_index == 5, "pilot sync phase");
    h = new(target, target_model, 7);
    cap.sec_sync = '{0, 0};
    h.take(cap);
    results.check(h.phase == -1 && h.start.comp[0].sec_index == 4 &&
                  h.start.comp[1].sec_index == 9, "indices without sync");
    cap.running = 0;
    h = new(target, target_model, 8);
    h.take(cap);
    results.check(h.refused && target_model.gen == 7, "refused capture armed the target");
  endtask

  // Two bands on one trajectory: L5 Doppler is 115/154 of L1's, both follow the distance
  task automatic check_trajectory();
    lgn_trajectory t;
    lgn_signal l1, l5;
    lgn_code c1, c5;
    lgn_aid_source source;
    lgn_aid_record r;
    real freq_before, after;
    t = lgn_trajectory::from_doppler(1000.0, 515.0);
    t.add_jerk(0.001, 98.0);
    results.check(t.doppler_hz(0.0) > 999.999 && t.doppler_hz(0.0) < 1000.001, "trajectory Doppler");
    results.check(t.rate_hz_s(0.002) > 515.0 + 98.0 / 0.190293672798365 * 0.001 - 0.01 &&
                  t.rate_hz_s(0.002) < 515.0 + 98.0 / 0.190293672798365 * 0.001 + 0.01,
                  "trajectory rate after the jerk");
    c1 = lgn_ca_codes::make(3, 63);
    c5 = lgn_l5_codes::make("l5", 'h0F0F, 630, 200);
    l1 = lgn_scenario::make_signal("l1", 0, c1, null, 0.0416, 0.0, 10.0, 1.0);
    l5 = lgn_scenario::make_signal("l5", 1, c5, null, -0.0312, 0.0, 100.0, 1.0);
    l1.follow_trajectory(t, 0.0);
    l5.follow_trajectory(t, 0.0);
    for (int k = 0; k < 96000; k++) begin
      l1.advance();
      l5.advance();
    end
    results.check((l5.carrier_cps + 0.0312) / (l1.carrier_cps - 0.0416) > 115.0 / 154.0 - 1.0e-9 &&
                  (l5.carrier_cps + 0.0312) / (l1.carrier_cps - 0.0416) < 115.0 / 154.0 + 1.0e-9,
                  "L5 Doppler is not 115/154 of L1's");
    results.check(l5.code_phase - 10.0 * l1.code_phase > 100.0 - 100.0 - 1.0e-6 &&
                  l5.code_phase - 10.0 * l1.code_phase < 100.0 - 100.0 + 1.0e-6,
                  "L1 and L5 code epochs drift apart");

    // records: Doppler and rate of the truth at the measurement, delivered after the latency
    source = new(t, 7, 0.01, 0.002);
    source.begin_at(0.005);
    results.check(source.poll(0.0069) == null, "record delivered before its latency");
    r = source.poll(0.0071);
    results.check(r != null && r.time_s == 0.005 && r.chan == 7 && r.on &&
                  r.freq == lgn_aid_units::freq_word(t.doppler_hz(0.005)) &&
                  r.rate == lgn_aid_units::rate_word(t.rate_hz_s(0.005)) && r.jerk == 98 * 256,
                  "aiding record from the truth");
    results.check(lgn_aid_record::from_beat(r.beat()).beat() == r.beat() && !r.malformed(),
                  "record does not survive its beat");
  endtask

  // Oscillator statistics: the clock error of white frequency noise spreads as h0/2 T, and
  // the frequency of random-walk noise as 2 pi^2 h_-2 T, over 200 independent clocks
  task automatic check_oscillator();
    real bias_square, drift_square, span, expected;
    int unsigned clocks, samples;
    clocks = 200;
    samples = 4000;
    span = real'(samples) / LgnSampleRate;
    bias_square = 0.0;
    drift_square = 0.0;
    for (int unsigned k = 0; k < clocks; k++) begin
      lgn_oscillator white, walk;
      white = new(1.0e-21, 0.0, 1000 + k);
      walk = new(0.0, 2.0e-20, 5000 + k);
      for (int unsigned n = 0; n < samples; n++) begin
        white.advance();
        walk.advance();
      end
      bias_square += white.bias_s * white.bias_s;
      drift_square += walk.drift * walk.drift;
    end
    expected = 1.0e-21 / 2.0 * span;
    results.check(bias_square / clocks > 0.65 * expected && bias_square / clocks < 1.35 * expected,
                  $sformatf("white frequency noise: clock error variance %0.3e, expected %0.3e",
                            bias_square / clocks, expected));
    expected = 2.0 * LgnPi * LgnPi * 2.0e-20 * span;
    results.check(drift_square / clocks > 0.65 * expected &&
                  drift_square / clocks < 1.35 * expected, $sformatf(
                  "random-walk frequency noise: drift variance %0.3e, expected %0.3e",
                  drift_square / clocks, expected));
  endtask

  initial begin
    results = new();
    check_conditioning();
    check_ca_codes();
    check_short_cycle();
    check_start_states();
    check_correlation(0, 1500.0, 0, 0);
    check_correlation(0, -2500.0, 1, 1);
    check_correlation(1, 800.0, 0, 0);
    check_aiding_fold();
    check_handover_rules();
    check_trajectory();
    check_oscillator();
    results.report();
    $finish;
  end
endmodule
