// Input conditioning test: DC steps, pulse blanking with hold-off and
// count, gain and saturation, AGC windows and register access, with a
// reset in mid-traffic, against a sample-by-sample model
module tb_input_cond;
  import lgn_pkg::*;

  // The notch filters are built and disabled, so they pass the samples on eight
  // cycles later, and the gain step then comes after a write in the strobe's period
  localparam bit HasNotch = 1'b1;
  localparam int unsigned Latency = HasNotch ? 14 : 6;
  localparam logic [RegAddrW-1:0] Base = 20'h01000;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = !clk;

  logic strobe = 0;
  iq4_t raw = '0;
  logic valid;
  iq4_t sample;
  reg_req_t req = '0;
  reg_rsp_t rsp;

  lgn_input_cond #(
      .HasNotch(HasNotch)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .strobe_i(strobe),
      .raw_i(raw),
      .valid_o(valid),
      .sample_o(sample),
      .notch_event_o(),
      .reg_req_i(req),
      .reg_rsp_o(rsp)
  );

  // Model registers
  int dc_en, mag_en, pow_en, dc_shift, gain, mag_thr, pow_thr, hold_len;
  int agc_window, agc_thresh;

  // Model state
  longint dc[2], dc_before[2];
  logic back_to_back;
  longint pow_hist[8];
  int hold, blank_count;
  logic last_blank, agc_skip;
  longint hist_work[8], hist[8], above_work, above;
  int agc_count, agc_seq;

  int unsigned checks = 0, errors = 0;
  longint unsigned cycle = 0;
  int unsigned blanked_seen = 0, saturated_seen = 0, windows_seen = 0;

  typedef struct {
    longint unsigned due;
    iq4_t value;
  } expected_t;
  expected_t due_q[$];

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void model_reset();
    dc_en = 0;
    mag_en = 0;
    pow_en = 0;
    dc_shift = 12;
    gain = 16;
    mag_thr = 0;
    pow_thr = 0;
    hold_len = 0;
    agc_window = 0;
    agc_thresh = 0;
    dc = '{0, 0};
    dc_before = '{0, 0};
    back_to_back = 0;
    foreach (pow_hist[i]) pow_hist[i] = 0;
    hold = 0;
    blank_count = 0;
    foreach (hist[i]) begin
      hist[i] = 0;
      hist_work[i] = 0;
    end
    above = 0;
    above_work = 0;
    agc_count = 0;
    agc_seq = 0;
    agc_skip = 0;
  endfunction

  function automatic longint floor_div(longint value, longint divisor);
    longint quotient;
    quotient = value / divisor;
    if (value % divisor != 0 && value < 0) quotient--;
    return quotient;
  endfunction

  function automatic int clamp4(longint value);
    if (value > 7) return 7;
    if (value < -8) return -8;
    return int'(value);
  endfunction

  // One sample through the model
  function automatic iq4_t model_sample(iq4_t in);
    longint x[2], e[2], d[2], q[2], m, p, window_power, base[2];
    logic trigger, enabled, blank;
    iq4_t result;
    x[0] = longint'(in.i);
    x[1] = longint'(in.q);

    // AGC on the raw sample
    if (agc_skip) begin
      agc_skip = 0;
    end else if (agc_window != 0) begin
      for (int c = 0; c < 2; c++) begin
        longint magnitude;
        magnitude = (x[c] < 0) ? -x[c] : x[c];
        hist_work[(magnitude>7)?7 : magnitude]++;
        if (magnitude >= agc_thresh) above_work++;
      end
      agc_count++;
      if (agc_count == agc_window) begin
        hist  = hist_work;
        above = above_work;
        foreach (hist_work[i]) hist_work[i] = 0;
        above_work = 0;
        agc_count  = 0;
        agc_seq++;
        windows_seen++;
      end
    end

    // DC removal
    for (int c = 0; c < 2; c++) begin
      // A strobe right after the previous one meets the estimate before
      // that sample's update, and its own update replaces that one
      base[c] = dc_en ? (back_to_back ? dc_before[c] : dc[c]) : 0;
      e[c] = x[c] * 65536 - base[c];
      dc_before[c] = dc[c];
      d[c] = floor_div(e[c], 4096);
      if (dc_en) dc[c] = base[c] + floor_div(e[c], longint'(1) << dc_shift);
      else dc[c] = 0;
      if (d[c] < -240 || d[c] > 240) fail($sformatf("model d %0d outside -240 to 240", d[c]));
      if (dc[c] < -8 * 65536 || dc[c] > 7 * 65536)
        fail($sformatf("model estimate %0d outside the range of x", dc[c]));
    end

    // Blanking
    m = (d[0] < 0 ? -d[0] : d[0]) + (d[1] < 0 ? -d[1] : d[1]);
    p = d[0] * d[0] + d[1] * d[1];
    for (int i = 7; i > 0; i--) pow_hist[i] = pow_hist[i-1];
    pow_hist[0]  = p;
    window_power = 0;
    foreach (pow_hist[i]) window_power += pow_hist[i];
    trigger = (mag_en && m > mag_thr) || (pow_en && window_power > pow_thr);
    enabled = mag_en || pow_en;
    blank   = enabled && (trigger || hold > 0);
    if (!enabled) hold = 0;
    else if (trigger) hold = hold_len;
    else if (hold > 0) hold--;
    last_blank = blank;
    if (blank) begin
      blank_count++;
      blanked_seen++;
      d[0] = 0;
      d[1] = 0;
    end

    // Gain and re-quantization
    for (int c = 0; c < 2; c++) begin
      q[c] = floor_div(d[c] * gain + 128, 256);
      if (q[c] > 7 || q[c] < -8) saturated_seen++;
    end
    result.i = 4'(clamp4(q[0]));
    result.q = 4'(clamp4(q[1]));
    return result;
  endfunction

  // Output check
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) $fatal(1, "watchdog: test did not finish");
    if (rst_n) begin
      logic expected;
      expected = due_q.size() != 0 && due_q[0].due == cycle;
      checks++;
      if (valid !== expected) fail($sformatf("valid_o %b, expected %b", valid, expected));
      if (expected) begin
        if (sample !== due_q[0].value)
          fail($sformatf(
               "sample %0d,%0d expected %0d,%0d",
               sample.i,
               sample.q,
               due_q[0].value.i,
               due_q[0].value.q
               ));
        void'(due_q.pop_front());
      end
    end
  end

  // One sample period: strobe, then the register slot at phase 5 and 6
  task automatic strobe_sample(iq4_t value);
    @(negedge clk);
    strobe = 1;
    raw = value;
    due_q.push_back('{due: cycle + Latency, value: model_sample(value)});
    @(negedge clk);
    strobe = 0;
    raw = iq4_t'($urandom());
    repeat (3) @(negedge clk);
  endtask

  task automatic finish_period(int unsigned used);
    repeat (3 - used) @(negedge clk);
  endtask

  // Register access in the slot after a sample
  task automatic reg_access(logic write, logic [10:0] offset, logic [31:0] wdata,
                            logic expect_error, output logic [31:0] rdata);
    @(negedge clk);
    req = '{valid: 1, write: write, addr: Base | RegAddrW'(offset), wdata: wdata};
    @(negedge clk);
    checks++;
    if (rsp.ready !== 1) fail($sformatf("no response at offset %h", offset));
    if (rsp.error !== expect_error)
      fail($sformatf("offset %h: error %b, expected %b", offset, rsp.error, expect_error));
    rdata = rsp.rdata;
    req.valid = 0;
  endtask

  task automatic sample_and_write(iq4_t value, logic [10:0] offset, logic [31:0] wdata);
    logic [31:0] unused;
    if (HasNotch && offset == 11'h008) gain = wdata[7:0];
    strobe_sample(value);
    reg_access(1, offset, wdata, 0, unused);
    finish_period(2);
    case (offset)
      11'h000: {pow_en, mag_en, dc_en} = {int'(wdata[2]), int'(wdata[1]), int'(wdata[0])};
      11'h004: dc_shift = wdata[3:0];
      11'h008: gain = wdata[7:0];
      11'h010: mag_thr = wdata[10:0];
      11'h014: pow_thr = wdata[22:0];
      11'h018: hold_len = wdata[15:0];
      11'h01C: blank_count = 0;
      11'h020: begin
        agc_window = wdata[23:0];
        foreach (hist_work[i]) hist_work[i] = 0;
        above_work = 0;
        agc_count  = 0;
      end
      11'h024: begin
        agc_thresh = wdata[3:0];
        foreach (hist_work[i]) hist_work[i] = 0;
        above_work = 0;
        agc_count  = 0;
      end
      default: fail($sformatf("test writes unknown offset %h", offset));
    endcase
  endtask

  // A write presented a given number of cycles after the strobe, so that it
  // meets a sample inside the chain
  task automatic sample_with_write_at(iq4_t value, int unsigned at, logic [10:0] offset,
                                      logic [31:0] wdata);
    @(negedge clk);
    strobe = 1;
    raw = value;
    if (at == 1 && (offset == 11'h020 || offset == 11'h024)) agc_skip = 1;
    due_q.push_back('{due: cycle + Latency, value: model_sample(value)});
    for (int unsigned phase = 1; phase < 8; phase++) begin
      @(negedge clk);
      if (phase == 1) begin
        strobe = 0;
        raw = iq4_t'($urandom());
      end
      if (phase == at)
        req = '{valid: 1, write: 1, addr: Base | RegAddrW'(offset), wdata: wdata};
      if (phase == at + 1) begin
        checks++;
        if (rsp.ready !== 1 || rsp.error !== 0) fail($sformatf("write at %h not answered", offset));
        req.valid = 0;
      end
    end
    case (offset)
      11'h01C: blank_count = (at <= 4 && last_blank) ? 1 : 0;
      11'h020, 11'h024: begin
        if (offset == 11'h020) agc_window = wdata[23:0];
        else agc_thresh = wdata[3:0];
        foreach (hist_work[i]) hist_work[i] = 0;
        above_work = 0;
        agc_count  = 0;
      end
      default: fail($sformatf("test writes unsupported offset %h", offset));
    endcase
  endtask

  // Register value as the model has it after the last sample
  function automatic logic [31:0] model_read(logic [10:0] offset);
    case (offset)
      11'h000: return 32'({pow_en[0], mag_en[0], dc_en[0]});
      11'h004: return 32'(dc_shift);
      11'h008: return 32'(gain);
      11'h010: return 32'(mag_thr);
      11'h014: return 32'(pow_thr);
      11'h018: return 32'(hold_len);
      11'h01C: return 32'(blank_count);
      11'h020: return 32'(agc_window);
      11'h024: return 32'(agc_thresh);
      11'h028: return 32'(agc_seq);
      11'h02C: return 32'(above);
      11'h050: return 32'(dc[0]);
      11'h054: return 32'(dc[1]);
      default: begin
        if (offset >= 11'h030 && offset < 11'h050) return 32'(hist[(offset-11'h030)/4]);
        return 'x;
      end
    endcase
  endfunction

  task automatic check_estimate_range(logic [10:0] offset, logic [31:0] rdata);
    checks++;
    if ($signed(rdata) < -8 * 65536 || $signed(rdata) > 7 * 65536)
      fail($sformatf("offset %h reads estimate %0d, outside -8 * 2^16 to 7 * 2^16", offset,
                     $signed(rdata)));
  endtask

  task automatic sample_and_check(iq4_t value, logic [10:0] offset);
    logic [31:0] rdata, expected;
    strobe_sample(value);
    expected = model_read(offset);
    reg_access(0, offset, 0, 0, rdata);
    finish_period(2);
    checks++;
    if (rdata !== expected)
      fail($sformatf("read offset %h: %h, expected %h", offset, rdata, expected));
    if (offset == 11'h050 || offset == 11'h054) check_estimate_range(offset, rdata);
  endtask

  function automatic iq4_t noise(int level, int offset_i, int offset_q);
    iq4_t value;
    value.i = 4'(clamp4(offset_i + int'($urandom_range(2 * level)) - level));
    value.q = 4'(clamp4(offset_q + int'($urandom_range(2 * level)) - level));
    return value;
  endfunction

  // One strobe in a given cycle after the last one, model and expected output included
  int unsigned last_gap = 8;
  task automatic strobe_after(int unsigned gap, iq4_t value);
    if (gap > 1) begin
      @(negedge clk);
      strobe = 0;
      raw = iq4_t'($urandom());
      repeat (gap - 2) @(negedge clk);
    end
    @(negedge clk);
    strobe = 1;
    raw = value;
    back_to_back = (gap == 1);
    due_q.push_back('{due: cycle + Latency, value: model_sample(value)});
    back_to_back = 0;
    last_gap = gap;
  endtask

  task automatic strobes_idle();
    @(negedge clk);
    strobe = 0;
    raw = iq4_t'($urandom());
    repeat (8) @(negedge clk);
  endtask

  task automatic read_estimates();
    logic [31:0] rdata;
    for (int c = 0; c < 2; c++) begin
      logic [10:0] offset;
      offset = 11'h050 + 11'(4 * c);
      reg_access(0, offset, 0, 0, rdata);
      checks++;
      if (rdata !== 32'(dc[c]))
        fail($sformatf("DC_EST %0d reads %0d, model %0d", c, $signed(rdata), dc[c]));
      check_estimate_range(offset, rdata);
    end
  endtask

  // Four spaced samples at -8, then two at +7 in consecutive cycles, with
  // k = 0 so that every update moves the estimate all the way to x
  task automatic test_dc_close();
    longint start_estimate[2];
    longint expected;
    sample_and_write(iq4_t'(0), 11'h004, 0);
    sample_and_write(iq4_t'(0), 11'h000, 1);
    for (int n = 0; n < 4; n++) strobe_after(8, iq4_t'({-4'sd8, -4'sd8}));
    start_estimate = dc;
    strobe_after(8, iq4_t'({4'sd7, 4'sd7}));
    strobe_after(1, iq4_t'({4'sd7, 4'sd7}));
    strobes_idle();
    read_estimates();
    for (int c = 0; c < 2; c++) begin
      expected = start_estimate[c] + floor_div(7 * 65536 - start_estimate[c], 1);
      checks++;
      if (dc[c] != expected || expected != 7 * 65536)
        fail($sformatf("model estimate %0d after the close pair, rule gives %0d", dc[c], expected));
    end

    // Later samples at gain 1, where d of -240 and -480 give different outputs
    strobes_idle();
    sample_and_write(iq4_t'({-4'sd8, -4'sd8}), 11'h008, 1);
    for (int n = 0; n < 24; n++) begin
      iq4_t value;
      value = (n % 2 == 0) ? iq4_t'({-4'sd8, -4'sd8}) : iq4_t'({4'sd7, 4'sd7});
      if (n % 6 == 5) sample_and_check(value, 11'h050 + 11'(4 * (n % 4 / 2)));
      else begin
        strobe_sample(value);
        finish_period(0);
      end
    end

    // The same pair again from the other side
    sample_and_write(iq4_t'({4'sd7, 4'sd7}), 11'h008, 16);
    strobe_after(8, iq4_t'({-4'sd8, -4'sd8}));
    strobe_after(1, iq4_t'({-4'sd8, -4'sd8}));
    strobes_idle();
    read_estimates();
  endtask

  // Bursts of close strobes, 1 to 7 cycles apart, among spaced ones, at a random
  // DC_SHIFT and DC level. Runs of three strobes in consecutive cycles are left out.
  task automatic test_dc_random();
    int bursts = 80;
    int pairs = 0;
    void'($value$plusargs("BURSTS=%d", bursts));
    sample_and_write(iq4_t'(0), 11'h000, 1);
    for (int burst = 0; burst < bursts; burst++) begin
      int level;
      level = $urandom_range(15) - 8;
      sample_and_write(noise(1, level, -1 - level), 11'h004, $urandom_range(15));
      if (burst % 10 == 9) sample_and_write(noise(1, level, -1 - level), 11'h008, $urandom_range(255));
      last_gap = 8;
      for (int n = 0; n < 40; n++) begin
        int unsigned gap;
        gap = ($urandom_range(1)) ? $urandom_range(7, 1) : $urandom_range(12, 8);
        if (n == 0) gap = 8;
        if (gap == 1 && last_gap == 1) gap = 2;
        if (gap == 1) pairs++;
        strobe_after(gap, (n % 9 == 4) ? iq4_t'($urandom()) : noise(2, level, -1 - level));
      end
      strobes_idle();
      read_estimates();
    end
    checks++;
    if (pairs < bursts) fail($sformatf("only %0d strobes in consecutive cycles", pairs));
    $display("input_cond: %0d strobes in consecutive cycles over %0d bursts", pairs, bursts);
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    model_reset();
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1;
    case (test_name)
      "all": run_all();
      "dc_close": test_dc_close();
      "dc_random": test_dc_random();
      default: fail({"unknown test ", test_name});
    endcase
    repeat (Latency + 4) @(negedge clk);
    checks++;
    if (due_q.size() != 0) fail($sformatf("%0d outputs never came", due_q.size()));
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

  task automatic run_all();

    // Reset values and pass-through
    sample_and_check(noise(8, 0, 0), 11'h000);
    sample_and_check(noise(8, 0, 0), 11'h004);
    sample_and_check(noise(8, 0, 0), 11'h008);
    repeat (200) begin
      strobe_sample(iq4_t'($urandom()));
      finish_period(0);
    end

    // Register map: read back, read-only and unassigned offsets
    begin
      logic [31:0] rdata;
      strobe_sample(noise(2, 0, 0));
      reg_access(1, 11'h010, 32'hFFFF_FFFF, 0, rdata);
      finish_period(2);
      mag_thr = 11'h7FF;
      sample_and_check(noise(2, 0, 0), 11'h010);
      foreach (hist[i]) sample_and_check(noise(2, 0, 0), 11'h030 + 11'(4 * i));
      strobe_sample(noise(2, 0, 0));
      reg_access(1, 11'h028, 5, 1, rdata);
      finish_period(2);
      strobe_sample(noise(2, 0, 0));
      reg_access(0, 11'h00C, 0, 1, rdata);
      finish_period(2);
      strobe_sample(noise(2, 0, 0));
      reg_access(0, 11'h7FC, 0, 1, rdata);
      finish_period(2);
      strobe_sample(noise(2, 0, 0));
      reg_access(1, 11'h060, 1, 1, rdata);
      finish_period(2);
      sample_and_write(noise(2, 0, 0), 11'h010, 0);
    end

    // DC steps with removal on, at two corners
    sample_and_write(noise(2, 3, -2), 11'h004, 6);
    sample_and_write(noise(2, 3, -2), 11'h000, 1);
    for (int step = 0; step < 4; step++) begin
      int offset_i, offset_q;
      offset_i = (step % 2 == 0) ? 4 : -3;
      offset_q = (step % 2 == 0) ? -2 : 3;
      for (int n = 0; n < ((step < 2) ? 600 : 1500); n++) begin
        iq4_t in;
        in = noise(2, offset_i, offset_q);
        strobe_sample(in);
        finish_period(0);
      end
      sample_and_check(noise(2, offset_i, offset_q), 11'h050);
      sample_and_check(noise(2, offset_i, offset_q), 11'h054);
      // The estimate must have settled to the step within one LSB
      checks++;
      if (dc[0] / 65536 > offset_i + 1 || dc[0] / 65536 < offset_i - 1)
        fail($sformatf("DC estimate %0d did not follow step to %0d", dc[0], offset_i));
      if (step == 1) sample_and_write(noise(2, offset_i, offset_q), 11'h004, 8);
    end

    // Pulse blanking by magnitude, hold-off 5
    sample_and_write(noise(1, 0, 0), 11'h000, 3);
    sample_and_write(noise(1, 0, 0), 11'h010, 128);
    sample_and_write(noise(1, 0, 0), 11'h018, 5);
    sample_and_write(noise(1, 0, 0), 11'h01C, 0);
    for (int n = 0; n < 800; n++) begin
      iq4_t in;
      in = (n % 97 == 50 || n % 97 == 53) ? iq4_t'({4'sd7, -4'sd8}) : noise(1, 0, 0);
      strobe_sample(in);
      finish_period(0);
    end
    sample_and_check(noise(1, 0, 0), 11'h01C);
    checks++;
    if (blank_count == 0) fail("no sample was blanked by magnitude");

    // Count clear meeting a blanked sample in the same cycle, and one
    // meeting none
    sample_and_write(noise(1, 0, 0), 11'h010, 0);
    sample_and_write(noise(1, 0, 0), 11'h018, 0);
    sample_with_write_at(iq4_t'({4'sd3, 4'sd3}), 4, 11'h01C, 0);
    sample_and_check(iq4_t'({4'sd0, 4'sd0}), 11'h01C);
    sample_with_write_at(iq4_t'({4'sd3, 4'sd3}), 3, 11'h01C, 0);
    sample_and_check(iq4_t'({4'sd0, 4'sd0}), 11'h01C);
    sample_and_write(noise(1, 0, 0), 11'h010, 128);

    // Pulse blanking by window power, hold-off 2, count cleared first
    sample_and_write(noise(1, 0, 0), 11'h000, 5);
    sample_and_write(noise(1, 0, 0), 11'h014, 40000);
    sample_and_write(noise(1, 0, 0), 11'h018, 2);
    sample_and_write(noise(1, 0, 0), 11'h01C, 0);
    for (int n = 0; n < 800; n++) begin
      iq4_t in;
      in = (n % 131 < 3) ? noise(2, 6, -6) : noise(2, 0, 0);
      strobe_sample(in);
      finish_period(0);
    end
    sample_and_check(noise(1, 0, 0), 11'h01C);
    sample_and_write(noise(1, 0, 0), 11'h000, 1);

    // Gain, including saturation and zero
    for (int trial = 0; trial < 12; trial++) begin
      sample_and_write(noise(8, 0, 0), 11'h008, (trial == 0) ? 0 : $urandom_range(255));
      for (int n = 0; n < 60; n++) begin
        strobe_sample(iq4_t'($urandom()));
        finish_period(0);
      end
    end

    // AGC windows, with a restart by a threshold write
    sample_and_write(noise(8, 0, 0), 11'h024, 3);
    sample_and_write(noise(8, 0, 0), 11'h020, 100);
    for (int n = 0; n < 1000; n++) begin
      strobe_sample(iq4_t'($urandom()));
      finish_period(0);
      if (n % 150 == 149) begin
        sample_and_check(iq4_t'($urandom()), 11'h028);
        sample_and_check(iq4_t'($urandom()), 11'h02C);
        for (int bin = 0; bin < 8; bin++) begin
          sample_and_check(iq4_t'($urandom()), 11'h030 + 11'(4 * bin));
        end
      end
      if (n == 420) sample_and_write(iq4_t'($urandom()), 11'h024, 6);
      if (n == 640) sample_with_write_at(iq4_t'($urandom()), 1, 11'h024, 2);
      if (n == 700) sample_with_write_at(iq4_t'($urandom()), 2, 11'h020, 64);
    end

    // Irregular strobes, back-to-back ones included, with every step on
    sample_and_write(noise(3, 1, -1), 11'h004, 5);
    sample_and_write(noise(3, 1, -1), 11'h020, 37);
    sample_and_write(noise(3, 1, -1), 11'h018, 3);
    sample_and_write(noise(3, 1, -1), 11'h010, 60);
    sample_and_write(noise(3, 1, -1), 11'h014, 30000);
    sample_and_write(noise(3, 1, -1), 11'h000, 7);
    for (int n = 0, previous_gap = 8; n < 3000; n++) begin
      int gap;
      gap = (n % 5 == 0) ? 1 : int'($urandom_range(2, 12));
      @(negedge clk);
      strobe = 1;
      raw = (n % 211 == 7) ? iq4_t'({-4'sd8, 4'sd7}) : noise(3, 1, -1);
      back_to_back = (previous_gap == 1);
      due_q.push_back('{due: cycle + Latency, value: model_sample(raw)});
      back_to_back = 0;
      if (gap > 1) begin
        @(negedge clk);
        strobe = 0;
        repeat (gap - 2) @(negedge clk);
      end
      previous_gap = gap;
    end
    @(negedge clk);
    strobe = 0;
    repeat (8) @(negedge clk);

    // Reset in mid-traffic, between a strobe and its output
    sample_and_write(noise(3, 2, 2), 11'h000, 7);
    sample_and_write(noise(3, 2, 2), 11'h010, 100);
    for (int n = 0; n < 50; n++) begin
      strobe_sample(noise(3, 2, 2));
      finish_period(0);
    end
    @(negedge clk);
    strobe = 1;
    raw = noise(3, 2, 2);
    @(negedge clk);
    strobe = 0;
    @(negedge clk);
    rst_n = 0;
    due_q.delete();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (4) @(negedge clk);
    sample_and_check(noise(3, 2, 2), 11'h000);
    sample_and_check(noise(3, 2, 2), 11'h01C);
    sample_and_check(noise(3, 2, 2), 11'h028);
    sample_and_write(noise(3, 2, 2), 11'h000, 1);
    for (int n = 0; n < 300; n++) begin
      strobe_sample(noise(3, 2, 2));
      finish_period(0);
    end

    // Reset released at the clock edge of a strobe, as the core's reset synchronizer
    // releases it: the chain is still in reset at that edge, so the strobe is lost
    repeat (10) @(negedge clk);
    rst_n = 0;
    due_q.delete();
    model_reset();
    repeat (3) @(negedge clk);
    strobe = 1;
    raw = noise(3, 2, 2);
    @(posedge clk);
    rst_n <= 1;
    @(negedge clk);
    strobe = 0;
    repeat (6) @(negedge clk);
    for (int n = 0; n < 20; n++) begin
      strobe_sample(noise(3, 2, 2));
      finish_period(0);
    end

    repeat (10) @(negedge clk);
    checks++;
    if (due_q.size() != 0) fail($sformatf("%0d outputs never came", due_q.size()));
    if (blanked_seen < 20 || saturated_seen < 50 || windows_seen < 8)
      fail($sformatf(
           "too few cases: %0d blanked, %0d saturated, %0d AGC windows",
           blanked_seen,
           saturated_seen,
           windows_seen
           ));
    $display("input_cond: %0d blanked, %0d saturated, %0d AGC windows", blanked_seen,
             saturated_seen, windows_seen);
  endtask

endmodule
