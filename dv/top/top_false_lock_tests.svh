// False-lock step of an adaptive channel, included in tb_top

localparam int FlChan = 12;
localparam int FlChips = 20;
// Epoch length in samples before the step. The lock and gain units count every
// epoch as 1 ms, so a short fast code keeps thousands of their epochs affordable.
localparam real FlEpochSamples = 150.0;
// C/N0 that the meter should read, and the front-end gain that keeps the
// strong signal inside the 4-bit range
localparam real FlMeterCn0 = 61.0;
localparam real FlScale = 1.0;
localparam real FlDoppler = 800.0;
localparam int FlAdaptiveEpochs = 3000;
localparam int FlCorrectEpochs = 5000;
// Loop movement allowed beside the step in the epoch that takes it, in units of 1/T
localparam real FlStepTolerance = 0.0005;
localparam logic [31:0] FlGainCtrl = 32'h8200_2001;
localparam logic [31:0] FlCn0Cfg = 32'h0000_000A;
localparam logic [31:0] FlTrackCfg = 32'h0014_1000;

// Short waits to reach Adaptive, and the reset values they are written back to
localparam logic [31:0] FlFastSettleScale = 32'h0;
localparam logic [31:0] FlFastPullIn = 32'd10;
localparam logic [31:0] FlFastStartHold = 32'd5;
localparam logic [31:0] FlFastPldCfg = 32'h0206;
localparam logic [31:0] FlResetSettleScale = 32'h0420_1010;
localparam logic [31:0] FlResetPullIn = 32'd75;
localparam logic [31:0] FlResetStartHold = 32'd75;
localparam logic [31:0] FlResetPldCfg = 32'h1006;

typedef struct {
  logic [31:0] lock_state;
  logic [31:0] events;
  logic [31:0] track_status;
  logic [31:0] gain_status;
  int mode;
  bit phase_lock;
  bit false_lock;
  real cn0;
  bit cn0_valid;
  longint freq_word;
  // NCO frequency less the signal's, in units of 1/T
  real freq_error;
} fl_view_t;

// Registers of the channel, and its carrier against the signal
task automatic fl_read(lgn_signal s, real epoch_len, output fl_view_t view);
  logic [31:0] status, low, high;
  logic [19:0] lock_base;
  lock_base = RegionLockChannel + 20'(FlChan * 'h100);
  host.read_ok(lock_base + 20'h04, view.lock_state);
  host.read_ok(lock_base + 20'h0C, view.events);
  host.read_ok(RegionTrackChannel + 20'(FlChan * 'h100) + 20'h08, view.track_status);
  host.read_ok(RegionGainChannel + 20'(FlChan * 'h100) + 20'h04, view.gain_status);
  read_status(FlChan, status);
  host.read_ok(RegionChannel + 20'(FlChan * 'h100) + 20'hB4, low);
  host.read_ok(RegionChannel + 20'(FlChan * 'h100) + 20'hB8, high);
  view.mode = int'(view.lock_state[22:20]);
  view.phase_lock = view.lock_state[16];
  view.false_lock = view.lock_state[17];
  view.cn0 = real'(view.lock_state[9:0]) / 16.0;
  view.cn0_valid = view.lock_state[10];
  view.freq_word = lgn_chan_model::sign_extend(longint'({high[15:0], low}), 48);
  view.freq_error = (real'(view.freq_word) / 281474976710656.0 - s.carrier_cps) * epoch_len;
endtask

function automatic string fl_describe(fl_view_t view);
  return $sformatf(
      "mode %0d, phase lock %0b, false lock %0b, C/N0 %0.2f dB-Hz (valid %0b), T %0d, loop mode %0d, loop %0b, gain set mode %0d, NCO off by %0.4f/T",
      view.mode, view.phase_lock, view.false_lock, view.cn0, view.cn0_valid,
      view.track_status[7:0], view.track_status[9:8], view.track_status[12],
      view.gain_status[10:8], view.freq_error);
endfunction

// Checks of every read while the signal is on
function automatic void fl_check_any(fl_view_t view, string when);
  results.check(view.lock_state[31] && view.mode != lgn_track_pkg::ChanModeLost, $sformatf(
                "%s: channel not running or Lost on a strong signal (%s)", when, fl_describe(view)));
  results.check(!(view.mode == lgn_track_pkg::ChanModeFallback && view.lock_state[9:0] == 0),
                $sformatf("%s: Fallback with a C/N0 of 0 on a strong signal (%s)", when,
                          fl_describe(view)));
endfunction

// Step of the loop engine for an interval of `n` samples, in cycles per sample: half a
// cycle over the interval, which the design meets within 2^-17
function automatic real fl_step_size(longint n);
  return 0.5 / real'(n);
endfunction

function automatic bit fl_corrected(fl_view_t view);
  return view.mode == lgn_track_pkg::ChanModeAdaptive && view.phase_lock && !view.false_lock &&
      magnitude(view.freq_error) < 0.25;
endfunction

// One sample after an epoch boundary of the signal, the carrier steps by exactly
// 1/(2T) in `sign`, with the phase taken a quarter cycle back so that the mean
// phase of every epoch after the step is that of the epoch before it
task automatic fl_step(lgn_signal s, real epoch_len, int sign, output longint boundary);
  real chips, rate, into, step;
  longint epoch;
  chips = real'(FlChips);
  rate = s.code_rate();
  epoch = longint'($floor(s.code_phase / chips)) + 2;
  boundary = front_end.count + longint'($ceil((real'(epoch) * chips - s.code_phase) / rate));
  while (front_end.count < boundary) @(posedge clk);
  results.check(front_end.count == boundary, $sformatf(
                "step meant for raw sample %0d, front end at %0d", boundary, front_end.count));

  // samples from the exact boundary to the present sample
  into = (s.code_phase - real'(epoch) * chips) / rate;
  results.check(into >= 0.0 && into < 1.0, $sformatf(
                "step %0.3f samples after the epoch boundary", into));
  step = real'(sign) / (2.0 * epoch_len);
  s.carrier_phase += -0.25 * real'(sign) + into * step;
  s.carrier_phase -= $floor(s.carrier_phase);
  s.carrier_cps += step;
endtask

task automatic fl_mode_regs(logic [31:0] settle, logic [31:0] pullin, logic [31:0] hold,
                            logic [31:0] pld);
  host.write_ok(RegionLock + 20'h44, settle);
  host.write_ok(RegionLock + 20'h2C, pullin);
  host.write_ok(RegionLock + 20'h3C, hold);
  host.write_ok(RegionLock + 20'h10, pld);
endtask

// One adaptive L1 channel at T = 1 on a clean short data code without bit
// transitions, stepped into a 180-degree false lock once it has sat in Adaptive
// for +FL_AFTER epochs
task automatic test_false_lock_step();
  lgn_code code;
  lgn_signal s;
  lgn_chan_setup setup;
  fl_view_t view;
  longint start, boundary, epoch_samples_int, prev_word;
  real epoch_len, model_cn0, noise, worst;
  int after, sign, watch, epochs, adaptive_at, flag_at, event_at, back_at, fixed_at, left;
  bit reset_modes, values, was_fixed;
  logic [31:0] late;
  int unsigned modes_seen;

  if (!$value$plusargs("FL_AFTER=%d", after)) after = 20;
  if (!$value$plusargs("FL_WATCH=%d", watch)) watch = FlCorrectEpochs;
  sign = $test$plusargs("FL_DOWN") ? -1 : 1;
  reset_modes = $test$plusargs("FL_RESET_MODES");
  $display("false-lock step %0s, %0d epochs after Adaptive, mode registers %0s", (sign > 0) ? "up" : "down",
           after, reset_modes ? "at reset throughout" : "short until Adaptive");

  bring_up();
  expect_updates = 1;
  values = $test$plusargs("FL_VALUES");
  front_end.band[0].scale = FlScale;

  // Signal with exactly FlEpochSamples per epoch at its Doppler
  code = lgn_ca_codes::make(3, FlChips);
  s = lgn_scenario::make_signal("g03", 0, code, null, if_of(0), FlDoppler, 0.0, 1.0);
  s.chip_cps = real'(FlChips) / FlEpochSamples - (s.carrier_cps - s.if_cps) * s.code_per_carrier;
  s.carrier_phase = rng.uniform();
  epoch_len = real'(FlChips) / s.code_rate();
  epoch_samples_int = longint'($ceil(epoch_len));
  noise = NoiseSigma * NoiseSigma * FlScale * FlScale + 1.0 / 12.0;
  s.amplitude = $sqrt(2.0 * noise * $pow(10.0, (FlMeterCn0 - 30.0) / 10.0) / epoch_len) / FlScale;
  model_cn0 = 10.0 * $log10((s.amplitude * FlScale) ** 2 * epoch_len / (2.0 * noise)) + 30.0;
  front_end.band[0].signals.push_back(s);
  start = future_index(6000);
  place_signal(s, start, 0.0);
  $display("epoch %0.3f samples, amplitude %0.3f, C/N0 %0.2f dB-Hz in the units' epochs",
           epoch_len, s.amplitude, model_cn0);

  // Gain and lock units
  host.write_ok(RegionGain + 20'h000, FlGainCtrl);
  host.write_ok(RegionLock + 20'h04, FlCn0Cfg);
  if (!reset_modes) fl_mode_regs(FlFastSettleScale, FlFastPullIn, FlFastStartHold, FlFastPldCfg);

  // Channel started on the carrier. The gain unit's loops are designed for epochs
  // of 48,000 samples and so are 320 times too narrow here, which leaves any start
  // error in place.
  setup = follow(s, FlChan, start);
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  configure(setup);
  host.write_ok(RegionTrackChannel + 20'(FlChan * 'h100) + 20'h00, FlTrackCfg);
  start_channel(setup);
  results.check(raw_count - index_offset < start, "channel was started after its start index");
  // Once the PLL runs, the dumps part from the model's at these short epochs and
  // the model's epochs fall one sample off, so the model follows the channel only
  // with +FL_VALUES
  if (!values) void'(model_actions.pop_back());
  wait_index(start);

  // Up to Adaptive
  adaptive_at = -1;
  for (epochs = 0; epochs < FlAdaptiveEpochs && adaptive_at < 0; epochs++) begin
    wait_samples(epoch_samples_int);
    fl_read(s, epoch_len, view);
    fl_check_any(view, $sformatf("start epoch %0d", epochs));
    if (view.mode == lgn_track_pkg::ChanModeAdaptive) adaptive_at = epochs;
  end
  results.check(adaptive_at >= 0, $sformatf("not in Adaptive %0d epochs after the start (%s)",
                                            FlAdaptiveEpochs, fl_describe(view)));
  if (adaptive_at < 0) return;
  $display("Adaptive %0d epochs after the start: %s", adaptive_at, fl_describe(view));
  if (!reset_modes)
    fl_mode_regs(FlResetSettleScale, FlResetPullIn, FlResetStartHold, FlResetPldCfg);

  // Settled in Adaptive before the step
  for (int k = 0; k < after; k++) begin
    wait_samples(epoch_samples_int);
    fl_read(s, epoch_len, view);
    fl_check_any(view, $sformatf("epoch %0d in Adaptive", k));
    if (view.mode != lgn_track_pkg::ChanModeAdaptive || !view.phase_lock)
      $display("epoch %0d in Adaptive: %s, events 0x%03h", k, fl_describe(view), view.events[8:0]);
  end
  $display("before the step: %s", fl_describe(view));
  host.read_ok(20'h048, late);
  $display("before the step: %0d late updates, longest update time %0d cycles", late[15:0],
           update_latency_max);
  results.check(view.mode == lgn_track_pkg::ChanModeAdaptive && view.track_status[7:0] == 1 &&
                view.phase_lock && !view.false_lock && magnitude(view.freq_error) < 0.25,
                $sformatf("before the step: expected Adaptive at T = 1 with phase lock on the carrier (%s)",
                          fl_describe(view)));
  host.write_ok(RegionLockChannel + 20'(FlChan * 'h100) + 20'h0C, 32'h1FF);

  fl_step(s, epoch_len, sign, boundary);
  $display("carrier stepped by %0.1f Hz at raw sample %0d", real'(sign) * LgnSampleRate / (2.0 * epoch_len),
           boundary);

  // Watch the channel for `watch` epochs after the step
  flag_at = -1;
  event_at = -1;
  back_at = -1;
  fixed_at = -1;
  left = 0;
  worst = 0.0;
  modes_seen = 0;
  was_fixed = 0;
  prev_word = view.freq_word;
  for (epochs = 0; epochs < watch; epochs++) begin
    wait_samples(epoch_samples_int);
    fl_read(s, epoch_len, view);
    fl_check_any(view, $sformatf("epoch %0d after the step", epochs));
    modes_seen |= 1 << view.mode;
    if (magnitude(view.freq_error) > magnitude(worst)) worst = view.freq_error;
    if (flag_at < 0 && view.false_lock) flag_at = epochs;
    if (event_at < 0 && view.events[2]) event_at = epochs;
    if (back_at < 0 && magnitude(worst) >= 0.25 && magnitude(view.freq_error) < 0.25) begin
      real jump, nearest;
      back_at = epochs;
      jump = real'(view.freq_word - prev_word) / 281474976710656.0;
      nearest = fl_step_size(epoch_samples_int);
      for (longint n = epoch_samples_int - 1; n <= epoch_samples_int + 1; n++)
        if (magnitude(magnitude(jump) - fl_step_size(n)) < magnitude(magnitude(jump) - nearest))
          nearest = fl_step_size(n);
      $display("NCO stepped by %0.6f/T, the step of the nearest interval length is %0.6f/T",
               jump * epoch_len, nearest * epoch_len);
      results.check(jump * real'(sign) > 0.0 && magnitude(magnitude(jump) - nearest) * epoch_len < FlStepTolerance,
                    $sformatf("NCO stepped by %0.6f/T toward the signal, expected %0.6f/T", jump * epoch_len * real'(sign),
                              nearest * epoch_len));
    end
    prev_word = view.freq_word;
    if (event_at >= 0 && fl_corrected(view)) begin
      if (fixed_at < 0) begin
        fixed_at = epochs;
        $display("corrected %0d epochs after the step: %s", epochs, fl_describe(view));
      end
      was_fixed = 1;
    end else begin
      if (was_fixed) begin
        left++;
        $display("epoch %0d after the step: no longer corrected (%s, events 0x%03h)", epochs,
                 fl_describe(view), view.events[8:0]);
      end
      was_fixed = 0;
    end
    if (epochs < 100 || epochs % 100 == 0)
      $display("epoch %0d after the step: %s, events 0x%03h", epochs, fl_describe(view),
               view.events[8:0]);
  end
  $display("after the step: false lock flagged at epoch %0d, LOCK_EVENTS[2] at %0d, NCO back within 1/(4T) at %0d, first corrected at %0d, %0d corrections lost, widest error %0.4f/T, modes seen 0b%07b",
           flag_at, event_at, back_at, fixed_at, left, worst, modes_seen);
  $display("epoch %0d after the step: %s, events 0x%03h", watch, fl_describe(view), view.events[8:0]);
  results.check(event_at >= 0, "no false-lock step or flag in LOCK_EVENTS[2] after the step");
  results.check(magnitude(worst) >= 0.25, $sformatf(
                "the step never put the NCO 1/(4T) off the signal (widest %0.4f/T)", worst));
  results.check(fixed_at >= 0, $sformatf(
                "not in Adaptive with phase lock, false lock clear and the NCO within 1/(4T) in the %0d epochs after the step",
                watch));
  // The state 5 s after the step is judged only when the row watches that long
  if (watch >= FlCorrectEpochs)
    results.check(fl_corrected(view), $sformatf(
                  "%0d epochs after the step: expected Adaptive with phase lock, false lock clear and the NCO within 1/(4T) (%s)",
                  watch, fl_describe(view)));
  else $display("the state %0d epochs after the step is not checked, the row stops at %0d", FlCorrectEpochs, watch);

  host.read_ok(20'h048, late);
  $display("at the end: %0d late updates, longest update time %0d cycles", late[15:0],
           update_latency_max);

  // Without the model the channel is stopped and its dumps dropped before the drain
  if (!values) begin
    stop_channel(FlChan);
    wait_samples(4 * epoch_samples_int);
    got[FlChan].delete();
  end
endtask

task automatic run_false_lock_test(string name, output bit handled);
  handled = 1;
  case (name)
    "top_false_lock_step": fork test_false_lock_step(); join
    default: handled = 0;
  endcase
endtask
