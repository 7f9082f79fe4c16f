// C/N0 of weak signals in the measurement records, from the front-end model, included in tb_top

localparam int Cn0CaChan = 7;
localparam int Cn0E1Chan = 44;
// Even code lengths, so that the E1 data code, the pilot code times +1, -1, ..., cancels
// over each half epoch. Short codes keep a second of the meter's epochs to 0.75M samples.
localparam int Cn0Chips = 16;
localparam int Cn0E1DataBase = 'h680;
localparam int Cn0E1PilotBase = 'h690;
localparam int Cn0E1SecBase = 'h6A0;
localparam real Cn0Weak = 25.0;
localparam real Cn0Tolerance = 1.0;
localparam real Cn0InputsTolerance = 0.5;
localparam int Cn0MeterMs = 1000;
localparam int unsigned Cn0RingSize = 32'h4000;

typedef struct {
  int chan;
  int epoch_code;
  real epoch_len;
  longint start;
  real model;
  longint checked_at;
  real record_cn0;
  real last_cn0;
  int records;
} cn0_run_t;

// The first record at or after one second of the meter's epochs is the one checked
function automatic void cn0_take_record(ref cn0_run_t run, input longint n, input logic [31:0] lock);
  longint due;
  due = run.start + longint'(real'(Cn0MeterMs >> run.epoch_code) * run.epoch_len);
  run.records++;
  run.last_cn0 = real'(lock[31:24]) / 4.0;
  if (n >= due && run.checked_at < 0) begin
    run.checked_at = n;
    run.record_cn0 = run.last_cn0;
  end
endfunction

task automatic cn0_read_records(ref cn0_run_t ca, ref cn0_run_t e1);
  logic [31:0] write_ptr;
  host.read_ok(RegionMeasDma + 20'h034, write_ptr);
  while (reader.read_ptr != write_ptr) begin
    logic [63:0] first;
    longint n;
    first = ring_word(reader.read_ptr, 0);
    n = longint'(ring_word(reader.read_ptr, 1));
    if (first[7:0] != 8'h01) results.fail($sformatf("record at slot 0x%0h has kind 0x%02h", reader.read_ptr, first[7:0]));
    else if (first[13:8] == 6'(ca.chan)) cn0_take_record(ca, n, first[63:32]);
    else if (first[13:8] == 6'(e1.chan)) cn0_take_record(e1, n, first[63:32]);
    else results.fail($sformatf("record at slot 0x%0h of chan %0d", reader.read_ptr, first[13:8]));
    reader.meas_records++;
    reader.read_ptr = (reader.read_ptr + 128) % Cn0RingSize;
  end
  host.write_ok(RegionMeasDma + 20'h038, 32'(reader.read_ptr));
endtask

// The meter's sums of lock.rst taken from the dumps that the model matched, up to the
// checked record: the consecutive product, the half product and the in-phase term of
// the tracked component over the half-epoch noise, and the half products of both
// components
function automatic real cn0_from_dumps(cn0_run_t run, int tracked, bit data_bits, string name);
  real signal_next, signal_half, signal_phase, signal_both, noise_one, noise_both, offset;
  real p_re, p_im, h_re, h_im, g_re, g_im, last_re, last_im, d_re, d_im;
  real bias;
  int taps[2][2];
  int epochs;
  bit have_last;
  taps = '{'{TapDataP, TapDataHalf}, '{TapPilotP, TapPilotHalf}};
  signal_next = 0.0;
  signal_half = 0.0;
  signal_phase = 0.0;
  signal_both = 0.0;
  noise_one = 0.0;
  noise_both = 0.0;
  epochs = 0;
  have_last = 0;
  for (int k = 0; k < record_expected[run.chan].size(); k++) begin
    epoch_dump_t d;
    real sign;
    d = record_expected[run.chan][k].dump;
    if (d.partial || longint'(d.index) > run.checked_at) continue;
    epochs++;
    for (int c = 0; c < 2; c++) begin
      p_re = real'(d.acc[taps[c][0]].i);
      p_im = real'(d.acc[taps[c][0]].q);
      h_re = real'(d.acc[taps[c][1]].i);
      h_im = real'(d.acc[taps[c][1]].q);
      g_re = p_re - h_re;
      g_im = p_im - h_im;
      d_re = h_re - g_re;
      d_im = h_im - g_im;
      noise_both += 0.5 * (d_re * d_re + d_im * d_im);
      signal_both += 0.5 * 4.0 * (h_re * g_re + h_im * g_im);
      if (c != tracked) continue;
      noise_one += d_re * d_re + d_im * d_im;
      signal_half += 4.0 * (h_re * g_re + h_im * g_im);
      signal_phase += p_re * p_re - 0.5 * (d_re * d_re + d_im * d_im);
      sign = (c == 1 && d.pilot.sec_chip) ? -1.0 : 1.0;
      p_re *= sign;
      p_im *= sign;
      if (have_last) signal_next += p_re * last_re + p_im * last_im;
      last_re = p_re;
      last_im = p_im;
      have_last = 1;
    end
  end
  offset = 30.0 - 10.0 * $log10(real'(1 << run.epoch_code));
  bias = data_bits ? 10.0 * $log10(20.0 / 19.0) : 0.0;
  // a pilot's consecutive products cancel until its secondary code is in step
  $display("cn0_weak: %s from %0d dumps: consecutive %s, half product %0.2f, in-phase %s, both components %0.2f dB-Hz",
           name, epochs,
           (signal_next > 0.0) ? $sformatf("%0.2f", 10.0 * $log10(signal_next / noise_one) + offset + bias) : "none",
           10.0 * $log10(signal_half / noise_one) + offset,
           (signal_phase > 0.0) ? $sformatf("%0.2f", 10.0 * $log10(signal_phase / noise_one) + offset) : "none",
           10.0 * $log10(signal_both / noise_both) + offset);
  return (signal_next > 0.0) ? 10.0 * $log10(signal_next / noise_one) + offset + bias : 0.0;
endfunction

task automatic cn0_finish_run(cn0_run_t run, string name);
  logic [31:0] value;
  real state_cn0, error;
  host.read_ok(RegionLockChannel + 20'(run.chan * 'h100) + 20'h04, value);
  state_cn0 = real'(value[9:0]) / 16.0;
  // The truth is the C/N0 after the quantizer, from the model
  error = run.record_cn0 - run.model;
  $display("cn0_weak: %s chan %0d: record of sample %0d (%0d ms of the meter) reads %0.2f dB-Hz, truth %0.3f dB-Hz (%0.1f before quantization), error %0.2f dB; %0d records, LOCK_STATE C/N0 %0.3f at the end",
           name, run.chan, run.checked_at, Cn0MeterMs, run.record_cn0, run.model, Cn0Weak, error, run.records, state_cn0);
  results.check(run.checked_at >= 0, $sformatf("%s: no measurement record after %0d ms of the meter", name, Cn0MeterMs));
  results.check(magnitude(error) <= Cn0Tolerance, $sformatf("%s: record C/N0 %0.2f dB-Hz, truth %0.2f dB-Hz",
                                                            name, run.record_cn0, run.model));
endtask

// A C/A style channel and an E1 style channel tracked on its pilot, both at 25 dB-Hz in the
// meter's units, in host operation with the open-loop set on the signal's own carrier and
// code, so that the figure is the meter's alone
task automatic test_cn0_weak();
  lgn_code code, data, pilot;
  lgn_signal ca_signal, e1_signal;
  lgn_chan_setup ca_setup, e1_setup;
  cn0_run_t ca, e1;
  longint start, meas_first, stop_at;
  real ca_inputs;

  bring_up();

  ca.chan = Cn0CaChan;
  ca.epoch_code = 0;
  ca.epoch_len = epoch_samples(0, Cn0Chips);
  code = lgn_ca_codes::make(5, Cn0Chips);
  ca_signal = add_signal("g05", 0, code, null, 1500.0, 0.0,
                         adapt_signal_cn0(Cn0Weak, 1.0, ca.epoch_len, ca.epoch_code));
  ca_signal.bit_epochs = 20;
  ca_signal.data_bits = new[60];
  foreach (ca_signal.data_bits[k]) ca_signal.data_bits[k] = rng.coin(0.5);

  e1.chan = Cn0E1Chan;
  e1.epoch_code = 2;
  e1.epoch_len = epoch_samples(0, Cn0Chips);
  pilot = lgn_memory_codes::make("e1c", Cn0Chips, 1, rng);
  data = lgn_memory_codes::make("e1b", Cn0Chips, 1, rng);
  foreach (data.chips[k]) data.chips[k] = pilot.chips[k] ^ k[0];
  pilot.set_secondary(25, 32'(AdaptE1Secondary));
  load_code(data, Cn0E1DataBase);
  load_code(pilot, Cn0E1PilotBase);
  load_secondary(pilot, Cn0E1SecBase);
  e1_signal = add_signal("e11", 0, data, pilot, -900.0, 0.0,
                         adapt_signal_cn0(Cn0Weak, 0.5, e1.epoch_len, e1.epoch_code));
  e1_signal.bit_epochs = 1;
  e1_signal.data_bits = new[1200];
  foreach (e1_signal.data_bits[k]) e1_signal.data_bits[k] = rng.coin(0.5);

  ca.model = adapt_model_cn0(ca_signal.amplitude, 1.0, ca.epoch_len, ca.epoch_code);
  e1.model = adapt_model_cn0(e1_signal.amplitude, 0.5, e1.epoch_len, e1.epoch_code);
  start = future_index(6000);
  ca.start = start;
  e1.start = start + 300;
  place_signal(ca_signal, ca.start, 0.0);
  place_signal(e1_signal, e1.start, 0.0);
  ca.checked_at = -1;
  e1.checked_at = -1;
  ca.records = 0;
  e1.records = 0;

  // One measurement every millisecond of samples
  setup_ring(Cn0RingSize);
  meas_first = start + 1000;
  host.write_ok(RegionMeasDma + 20'h004, MeasPeriod);
  host.write_ok(RegionMeasDma + 20'h008, 32'(meas_first));
  host.write_ok(RegionMeasDma + 20'h00C, 32'(meas_first >> 32));

  // Host operation, lock unit epochs of 1 and 4 ms, both E1 components in the meter as
  // from reset (LOCK_CFG.ONE clear)
  ca_setup = follow(ca_signal, ca.chan, ca.start);
  lgn_scenario::set_comp(ca_setup.comp[0], code, 0, 0);
  ca_setup.compute_start_states();
  configure(ca_setup);
  host.write_ok(RegionTrackChannel + 20'(ca.chan * 'h100) + 20'h00, {11'd0, 5'd20, 16'd0});
  host.write_ok(RegionLockChannel + 20'(ca.chan * 'h100) + 20'h00, 32'(ca.epoch_code));
  e1_setup = follow(e1_signal, e1.chan, e1.start);
  lgn_scenario::set_comp(e1_setup.comp[0], data, Cn0E1DataBase, 0);
  lgn_scenario::set_comp(e1_setup.comp[1], pilot, Cn0E1PilotBase, Cn0E1SecBase);
  e1_setup.comp[1].sec_index = 0;
  configure(e1_setup);
  host.write_ok(RegionTrackChannel + 20'(e1.chan * 'h100) + 20'h00, {11'd0, 5'd1, 15'd0, 1'b1});
  host.write_ok(RegionLockChannel + 20'(e1.chan * 'h100) + 20'h00, 32'(e1.epoch_code));
  start_channel(ca_setup);
  start_channel(e1_setup);
  host.write_ok(RegionMeasDma + 20'h000, 32'h1);
  results.check(raw_count - index_offset < ca.start, "channels were started after their start index");

  // Until both have a record after one second of their meter
  stop_at = e1.start + longint'(real'(Cn0MeterMs >> e1.epoch_code) * e1.epoch_len) + 2 * MeasPeriod;
  if (ca.start + longint'(real'(Cn0MeterMs) * ca.epoch_len) + 2 * MeasPeriod > stop_at)
    stop_at = ca.start + longint'(real'(Cn0MeterMs) * ca.epoch_len) + 2 * MeasPeriod;
  while (raw_count - index_offset < stop_at) begin
    wait_samples(4 * MeasPeriod);
    cn0_read_records(ca, e1);
  end
  cn0_read_records(ca, e1);
  // The C/A meter against its own inputs: two steps of the log table, the record's
  // quarter dB and the epochs at bit edges, which take another signal term
  ca_inputs = cn0_from_dumps(ca, 0, 1, "GPS C/A");
  void'(cn0_from_dumps(e1, 1, 0, "E1 pilot"));
  results.check(magnitude(ca.record_cn0 - ca_inputs) <= Cn0InputsTolerance, $sformatf(
                "GPS C/A: record C/N0 %0.2f dB-Hz, %0.2f dB-Hz from the dumps by the meter's sums",
                ca.record_cn0, ca_inputs));
  cn0_finish_run(ca, "GPS C/A");
  cn0_finish_run(e1, "E1 pilot");
endtask

task automatic run_cn0_test(string name, output bit handled);
  handled = 1;
  case (name)
    "top_cn0_weak": fork test_cn0_weak(); join
    default: handled = 0;
  endcase
endtask
