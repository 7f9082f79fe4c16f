// Notch filter pair test against the real-arithmetic model: tones at several
// offsets and powers, two tones, a tone below the threshold, a tone that jumps,
// close samples and a reset in mid-track
module tb_notch;
  timeunit 1ns; timeprecision 1ps;
  import lgn_pkg::*;
  import lgn_notch_pkg::*;
  import lgn_dv_pkg::*;

  `include "notch_model.svh"

  localparam int unsigned Spacing = 8;
  localparam int unsigned Latency = 8;
  localparam real NoiseSigma = 32.0;

  // Tolerances: output against the model (rms, and samples that the model leaves
  // untouched), frequency report against the model and the model against the tone
  localparam real OutTolerance = 3.0;
  localparam real RmsTolerance = 8.0;
  localparam real ExactShare = 0.005;
  localparam int FreqTolerance = 100;
  localparam int ToneTolerance = 256;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = !clk;

  logic valid_in = 0, valid_next = 0;
  notch_sample_t x_in = '0;
  logic valid_out, notch_event;
  notch_sample_t out;
  logic access = 0, write = 0;
  logic [5:0] offset = '0;
  logic [RegDataW-1:0] wdata = '0;
  logic reg_error;
  logic [RegDataW-1:0] rdata;

  lgn_notch_pair u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .valid_next_i(valid_next),
      .valid_i     (valid_in),
      .x_i         (x_in),
      .valid_o     (valid_out),
      .out_o       (out),
      .event_o     (notch_event),
      .access_i    (access),
      .write_i     (write),
      .offset_i    (offset),
      .wdata_i     (wdata),
      .error_o     (reg_error),
      .rdata_o     (rdata)
  );

  notch_pair_model model;
  lgn_rng rng;
  int unsigned checks = 0, errors = 0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle++;

  // Tones of the current stimulus
  real tone_amp[$], tone_freq[$], tone_phase[$];
  longint sample_count = 0;

  // Expected outputs in order
  real expect_re[$], expect_im[$];
  bit expect_exact[$];
  int unsigned compared = 0, mismatched = 0, dut_events = 0, exact_missed = 0, exact_total = 0;
  real diff_square = 0.0, diff_max = 0.0;
  bit window_open = 0;
  int unsigned window_count = 0;
  real window_power = 0.0;

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // Register access, answered in the same cycle
  task automatic reg_write(int filter, logic [4:0] reg_offset, logic [31:0] data,
                           bit expect_error = 0);
    @(negedge clk);
    access = 1;
    write  = 1;
    offset = {filter[0], reg_offset};
    wdata  = data;
    #1;
    check(reg_error == expect_error, $sformatf(
          "write of filter %0d offset 0x%0h: error %0b", filter, reg_offset, reg_error));
    @(negedge clk);
    access = 0;
    write  = 0;
  endtask

  task automatic reg_read(int filter, logic [4:0] reg_offset, output logic [31:0] data);
    @(negedge clk);
    access = 1;
    write  = 0;
    offset = {filter[0], reg_offset};
    #1;
    data = rdata;
    check(!reg_error, $sformatf(
          "read of filter %0d offset 0x%0h answered an error", filter, reg_offset));
    @(negedge clk);
    access = 0;
  endtask

  task automatic configure(int filter, bit enable, int pole = 8, int step = 8, int avg = 8,
                           int thresh = 1024);
    model.filter[filter].enable = enable;
    model.filter[filter].pole = pole;
    model.filter[filter].step = step;
    model.filter[filter].avg = avg;
    model.filter[filter].thresh = real'(thresh);
    if (!enable) model.filter[filter].clear();
    reg_write(filter, NotchOffThresh, 32'(thresh));
    reg_write(filter, NotchOffCtrl, {16'd0, 4'(avg), 4'(step), 4'(pole), 3'd0, enable});
  endtask

  // Stimulus sample: tones, noise, rounding and the range of the blanked sample,
  // or a fixed value when one is set
  bit fixed_next = 0;
  int fixed_re, fixed_im;

  function automatic void make_sample(output int x_re, output int x_im);
    real re, im;
    if (fixed_next) begin
      fixed_next = 0;
      x_re = fixed_re;
      x_im = fixed_im;
      return;
    end
    re = NoiseSigma * rng.gauss() / $sqrt(2.0);
    im = NoiseSigma * rng.gauss() / $sqrt(2.0);
    foreach (tone_amp[t]) begin
      re += tone_amp[t] * $cos(2.0 * LgnPi * tone_phase[t]);
      im += tone_amp[t] * $sin(2.0 * LgnPi * tone_phase[t]);
      tone_phase[t] += tone_freq[t];
      tone_phase[t] -= $floor(tone_phase[t]);
    end
    x_re = int'(notch_filter_model::clamp($floor(re + 0.5), -240.0, 240.0));
    x_im = int'(notch_filter_model::clamp($floor(im + 0.5), -240.0, 240.0));
  endfunction

  // One sample into the pair, `gap` cycles after the previous one
  task automatic drive(int gap = Spacing);
    int x_re, x_im;
    real out_re, out_im;
    repeat (gap - 3) @(negedge clk);
    @(negedge clk);
    valid_next = 1;
    make_sample(x_re, x_im);
    @(negedge clk);
    valid_next = 0;
    valid_in = 1;
    x_in = '{re: NotchSampleW'(x_re), im: NotchSampleW'(x_im)};
    if (gap >= Spacing) begin
      model.take(real'(x_re), real'(x_im), out_re, out_im);
      expect_exact.push_back(!model.filter[0].lock && !model.filter[1].lock);
    end else begin
      out_re = real'(x_re);
      out_im = real'(x_im);
      expect_exact.push_back(1);
    end
    expect_re.push_back(out_re);
    expect_im.push_back(out_im);
    sample_count++;
    @(negedge clk);
    valid_in = 0;
  endtask

  task automatic run(int samples);
    repeat (samples) drive();
  endtask

  always @(posedge clk) begin
    if (rst_n && notch_event) dut_events++;
    if (rst_n && valid_out) begin
      real out_re, out_im;
      bit exact;
      if (expect_re.size() == 0) begin
        fail("output without a sample");
      end else begin
        out_re = expect_re.pop_front();
        out_im = expect_im.pop_front();
        exact  = expect_exact.pop_front();
        compared++;
        if (magnitude(
                real'(out.re) - out_re
            ) > OutTolerance || magnitude(
                real'(out.im) - out_im
            ) > OutTolerance)
          mismatched++;
        if (window_open) begin
          window_count++;
          window_power += real'(out.re) ** 2 + real'(out.im) ** 2;
        end
        diff_square += (real'(out.re) - out_re) ** 2 + (real'(out.im) - out_im) ** 2;
        if (magnitude(real'(out.re) - out_re) > diff_max)
          diff_max = magnitude(real'(out.re) - out_re);
        if (exact && (real'(out.re) != out_re || real'(out.im) != out_im)) begin
          exact_missed++;
          exact_total++;
        end
      end
    end
  end

  // Output against the model, at most MismatchShare of the samples off
  task automatic check_outputs(string phase);
    repeat (Latency + 2) @(negedge clk);
    check(expect_re.size() == 0, $sformatf("%s: %0d samples without output", phase, expect_re.size()
          ));
    check(
        compared > 0 && $sqrt(diff_square / real'(compared)) <= RmsTolerance, $sformatf(
        "%s: output differs from the model by %.2f rms", phase, $sqrt(diff_square / real'(compared))
        ));
    check(real'(exact_missed) <= ExactShare * real'(compared), $sformatf(
          "%s: %0d samples changed where the model passes them", phase, exact_missed));
    if (window_count > 0) begin
      check(window_power / real'(window_count) <= 2.0 * NoiseSigma * NoiseSigma, $sformatf(
            "%s: output power %.0f, the tones are not removed",
            phase,
            window_power / real'(window_count)
            ));
    end
    $display("%s: %0d of %0d outputs off the model by more than %.0f, rms %.2f, max %.1f", phase,
             mismatched, compared, OutTolerance, $sqrt(diff_square / real'(compared)), diff_max);
    clear_stats();
  endtask

  function automatic void clear_stats();
    compared = 0;
    mismatched = 0;
    diff_square = 0.0;
    diff_max = 0.0;
    exact_missed = 0;
    window_count = 0;
    window_power = 0.0;
    window_open = 0;
  endfunction

  function automatic int freq_lsb(real cycles_per_sample);
    real wrapped;
    wrapped = cycles_per_sample - $floor(cycles_per_sample + 0.5);
    return int'($floor(wrapped * 1048576.0 + 0.5));
  endfunction

  function automatic int wrap_diff(int a, int b);
    int diff;
    diff = (a - b) % 1048576;
    if (diff >= 524288) diff -= 1048576;
    if (diff < -524288) diff += 1048576;
    return diff;
  endfunction

  // Lock state, frequency report and lock against the model and the true tone
  task automatic check_filter(int filter, string phase, bit expect_lock, real true_freq = 0.0);
    logic [31:0] status, freq;
    int reported, model_freq;
    reg_read(filter, NotchOffStatus, status);
    reg_read(filter, NotchOffFreq, freq);
    reported   = $signed(freq);
    model_freq = freq_lsb(model.filter[filter].freq());
    check(model.filter[filter].lock == expect_lock, $sformatf(
          "%s: model filter %0d lock %0b, the scenario needs %0b",
          phase,
          filter,
          model.filter[filter].lock,
          expect_lock
          ));
    check(status[0] == model.filter[filter].lock, $sformatf(
          "%s: filter %0d lock %0b, model %0b", phase, filter, status[0], model.filter[filter].lock
          ));
    check(freq[31:20] == {12{freq[19]}}, $sformatf("%s: FREQ 0x%08h not sign-extended", phase, freq
          ));
    if (expect_lock) begin
      check(magnitude(wrap_diff(reported, model_freq)) <= FreqTolerance, $sformatf(
            "%s: filter %0d FREQ %0d, model %0d", phase, filter, reported, model_freq));
      check(
          magnitude(wrap_diff(model_freq, freq_lsb(true_freq))) <= ToneTolerance, $sformatf(
          "%s: model filter %0d at %0d, tone at %0d", phase, filter, model_freq, freq_lsb(true_freq)
          ));
    end
    $display("%s: filter %0d lock %0b FREQ %0d model %0d tone %0d", phase, filter, status[0],
             reported, model_freq, freq_lsb(true_freq));
  endtask

  task automatic set_tones(real amplitudes[$], real freqs[$]);
    tone_amp  = amplitudes;
    tone_freq = freqs;
    tone_phase.delete();
    foreach (amplitudes[t]) tone_phase.push_back(rng.uniform());
  endtask

  // Disable and enable both filters; a disabled filter and one that has taken a
  // single sample since its enable read a zero state
  task automatic restart_filters(int pole = 8, int step = 8);
    logic [31:0] value;
    configure(0, 0);
    configure(1, 0);
    repeat (40) @(negedge clk);
    for (int f = 0; f < 2; f++) begin
      reg_read(f, NotchOffFreq, value);
      check(value == 0, $sformatf("filter %0d disabled: FREQ 0x%08h", f, value));
      reg_read(f, NotchOffZero, value);
      check(value == 0, $sformatf("filter %0d disabled: ZERO 0x%08h", f, value));
      reg_read(f, NotchOffPower, value);
      check(value == 0, $sformatf("filter %0d disabled: POWER 0x%08h", f, value));
    end
    configure(0, 1, pole, step);
    configure(1, 1, pole, step);
    fixed_next = 1;
    fixed_re   = 8;
    fixed_im   = -5;
    drive();
    repeat (Spacing) @(negedge clk);
    for (int f = 0; f < 2; f++) begin
      reg_read(f, NotchOffZero, value);
      check(value == 0 && model.filter[f].z_re == 0.0 && model.filter[f].z_im == 0.0, $sformatf(
            "filter %0d one sample after enable: ZERO 0x%08h", f, value));
    end
  endtask

  // Tests
  task automatic test_offsets();
    real amplitudes[4] = '{100.0, 60.0, 40.0, 128.0};
    real freqs[4] = '{0.01, -0.07, 0.23, -0.31};
    for (int k = 0; k < 4; k++) begin
      string phase;
      // Half of the tones with the reset pole and step, half with a wider, faster notch
      phase = $sformatf("tone %.0f at %.3f, K = M = %0d", amplitudes[k], freqs[k],
                        (k % 2 == 0) ? 6 : 8);
      set_tones('{amplitudes[k]}, '{freqs[k]});
      restart_filters((k % 2 == 0) ? 6 : 8, (k % 2 == 0) ? 6 : 8);
      run(4000);
      window_open = 1;
      run(2000);
      check_outputs(phase);
      check_filter(0, phase, 1, freqs[k]);
      check_filter(1, phase, 0);
    end
  endtask

  task automatic test_two_tones();
    set_tones('{100.0, 50.0}, '{0.02, -0.15});
    restart_filters();
    run(10000);
    window_open = 1;
    run(2000);
    check_outputs("two tones");
    check_filter(0, "two tones", 1, 0.02);
    check_filter(1, "two tones", 1, -0.15);
  endtask

  task automatic test_below();
    set_tones('{16.0}, '{0.05});
    restart_filters();
    run(10000);
    check_outputs("below threshold");
    check(exact_total == 0, $sformatf("below threshold: %0d samples changed", exact_total));
    check_filter(0, "below threshold", 0);
    check_filter(1, "below threshold", 0);
    check(dut_events == 0, $sformatf("below threshold: %0d lock events", dut_events));
  endtask

  task automatic test_jump();
    int events_before;
    set_tones('{100.0}, '{0.05});
    // The event count is compared exactly, which the wider, faster notch keeps
    // clear of threshold chatter
    restart_filters(6, 6);
    run(6000);
    check_filter(0, "before the jump", 1, 0.05);
    events_before = dut_events;
    tone_freq[0]  = -0.12;
    run(6000);
    window_open = 1;
    run(2000);
    check_outputs("jump");
    check_filter(0, "after the jump", 1, -0.12);
    check(dut_events - events_before == model.events[0] + model.events[1] - 1, $sformatf(
          "jump: %0d lock events after the jump, model %0d",
          dut_events - events_before,
          model.events[0] + model.events[1] - 1
          ));
  endtask

  // Close samples pass unchanged and leave the state alone
  task automatic test_close();
    set_tones('{100.0}, '{-0.04});
    restart_filters(6, 6);
    run(4000);
    for (int k = 0; k < 200; k++) begin
      drive();
      drive(3 + (k % 5));
      repeat (Spacing) @(negedge clk);
    end
    run(1000);
    check_outputs("close samples");
    check_filter(0, "close samples", 1, -0.04);
  endtask

  task automatic test_reset();
    logic [31:0] value;
    set_tones('{100.0}, '{0.12});
    restart_filters();
    run(5000);
    check_filter(0, "before reset", 1, 0.12);

    // Reset in the middle of a sample's steps
    drive();
    repeat (3) @(negedge clk);
    rst_n = 0;
    expect_re.delete();
    expect_im.delete();
    expect_exact.delete();
    clear_stats();
    model = new();
    repeat (4) @(negedge clk);
    rst_n = 1;
    check_first_cycle();
    reg_read(0, NotchOffCtrl, value);
    check(value == 32'h8880, $sformatf("CTRL after reset 0x%08h", value));
    reg_read(0, NotchOffThresh, value);
    check(value == 32'd1024, $sformatf("THRESH after reset %0d", value));
    for (int f = 0; f < 2; f++) begin
      reg_read(f, NotchOffStatus, value);
      check(value == 0, $sformatf("STATUS %0d after reset 0x%08h", f, value));
      reg_read(f, NotchOffFreq, value);
      check(value == 0, $sformatf("FREQ %0d after reset 0x%08h", f, value));
      reg_read(f, NotchOffPower, value);
      check(value == 0, $sformatf("POWER %0d after reset 0x%08h", f, value));
    end
    run(500);
    check_outputs("after reset, disabled");
    configure(0, 1);
    configure(1, 1);
    run(5000);
    check_outputs("after reset");
    check_filter(0, "after reset", 1, 0.12);
  endtask

  // Register map: read-only and unassigned offsets, event bit
  task automatic test_registers();
    logic [31:0] value;
    reg_write(0, NotchOffFreq, 32'h1, 1);
    reg_write(1, NotchOffPower, 32'h1, 1);
    reg_write(0, NotchOffZero, 32'h1, 1);
    reg_write(0, 5'h18, 32'h1, 1);
    reg_write(1, NotchOffThresh, 32'hFFFF_FFFF);
    reg_read(1, NotchOffThresh, value);
    check(value == 32'h003F_FFFF, $sformatf("THRESH keeps 22 bits, read 0x%08h", value));
    set_tones('{100.0}, '{0.08});
    configure(1, 0);
    configure(0, 1);
    run(4000);
    reg_read(0, NotchOffStatus, value);
    check(value[1:0] == 2'b11, $sformatf("STATUS after lock 0x%08h", value));
    reg_write(0, NotchOffStatus, 32'h0);
    reg_read(0, NotchOffStatus, value);
    check(value[1] == 1'b1, "EVENT cleared by writing 0");
    reg_write(0, NotchOffStatus, 32'h2);
    reg_read(0, NotchOffStatus, value);
    check(value[1:0] == 2'b01, $sformatf("STATUS after clear 0x%08h", value));
    reg_read(0, NotchOffZero, value);
    check(value != 0, "ZERO reads zero while locked");
    check_outputs("registers");
  endtask

  // Register reads in the first cycle after reset see the reset values
  task automatic check_first_cycle();
    logic [4:0] offsets[6] = '{
        NotchOffCtrl,
        NotchOffThresh,
        NotchOffStatus,
        NotchOffFreq,
        NotchOffPower,
        NotchOffZero
    };
    logic [31:0] expected[6] = '{32'h8880, 32'd1024, 32'h0, 32'h0, 32'h0, 32'h0};
    access = 1;
    write  = 0;
    for (int f = 0; f < 2; f++) begin
      foreach (offsets[k]) begin
        offset = {f[0], offsets[k]};
        #0.1;
        check(rdata == expected[k] && !reg_error, $sformatf(
              "first cycle after reset: filter %0d offset 0x%02h reads 0x%08h", f, offsets[k], rdata
              ));
      end
    end
    access = 0;
  endtask

  string test_name;

  initial begin
    model = new();
    rng   = new(64'h5EED_0001);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "offsets";
    repeat (3) @(negedge clk);
    rst_n = 1;
    check_first_cycle();
    repeat (2) @(negedge clk);
    case (test_name)
      "offsets": test_offsets();
      "two_tones": test_two_tones();
      "below": test_below();
      "jump": test_jump();
      "close": test_close();
      "reset": test_reset();
      "registers": test_registers();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (3_000_000) @(posedge clk);
    $display("TEST FAILED watchdog");
    $fatal(1, "watchdog");
  end

endmodule
