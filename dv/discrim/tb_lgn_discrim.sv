// Discriminator unit test against a real-arithmetic model
module tb_lgn_discrim;
  import lgn_pkg::*;

  // Figures of the discriminator specification
  localparam int unsigned Latency = 63;
  localparam real AngleTol = 1.0;
  localparam real MagTol = 1.0;

  localparam real Pi = 3.14159265358979323846;
  localparam longint unsigned CyclesPerUpdate = 10;

  typedef struct {
    discrim_in_t data;
    longint unsigned cycle;
  } sent_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid_in = 1'b0;
  discrim_in_t in_data = '0;
  logic valid_out;
  discrim_out_t out_data;

  longint unsigned cycle = 0;
  longint unsigned watchdog_cycles = 1000;
  sent_t sent_q[$];
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned outputs = 0;
  real max_angle_err = 0.0;
  real max_mag_err = 0.0;
  real max_code_err = 0.0;
  logic [DiscrimTagW-1:0] next_tag = '0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) $fatal(1, "watchdog: test did not finish");
  end

  lgn_discrim dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid_in),
      .in_i   (in_data),
      .valid_o(valid_out),
      .out_o  (out_data)
  );

  // Reference model
  function automatic real angle_model(longint x, longint y, bit two_quadrant);
    if (x == 0 && y == 0) return 0.0;
    if (two_quadrant && x < 0) begin
      x = -x;
      y = -y;
    end
    return $atan2(real'(y), real'(x)) / (2.0 * Pi) * 65536.0;
  endfunction

  function automatic real mag_model(longint x, longint y);
    return $sqrt(real'(x) * real'(x) + real'(y) * real'(y));
  endfunction

  function automatic real clamp(real value, real low, real high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Code error rule on the magnitudes that the block reports
  function automatic longint code_rule(longint e, longint l);
    real ratio;
    longint rounded;
    if (e + l == 0) return 0;
    ratio   = 32768.0 * real'(e - l) / real'(e + l);
    rounded = longint'($floor(abs_real(ratio) + 0.5));
    if (ratio < 0.0) rounded = -rounded;
    if (rounded > 32767) rounded = 32767;
    if (rounded < -32768) rounded = -32768;
    return rounded;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
  endfunction

  task automatic check_angle(string name, longint got, real ideal);
    real err;
    err = abs_real(real'(got) - ideal);
    checks++;
    if (err > max_angle_err) max_angle_err = err;
    if (err > AngleTol) fail($sformatf("%s: got %0d, model %f", name, got, ideal));
  endtask

  task automatic check_mag(string name, longint got, real ideal);
    real err;
    err = abs_real(real'(got) - ideal);
    checks++;
    if (err > max_mag_err) max_mag_err = err;
    if (err > MagTol) fail($sformatf("%s: got %0d, model %f", name, got, ideal));
  endtask

  task automatic check_update(sent_t sent, discrim_out_t got, longint unsigned at);
    discrim_in_t d;
    real e_true, l_true, code_true, code_tol, err;
    longint code_exp;
    d = sent.data;

    checks++;
    if (at - sent.cycle != Latency) begin
      fail($sformatf("tag %0h: latency %0d, expected %0d", d.tag, at - sent.cycle, Latency));
    end
    checks++;
    if (got.tag !== d.tag) fail($sformatf("tag: got %0h, expected %0h", got.tag, d.tag));
    checks++;
    if ($isunknown(got)) fail($sformatf("tag %0h: unknown bits in the output", d.tag));

    checks++;
    if (got.phase > 16'sd16383 || got.phase < -16'sd16384) begin
      fail($sformatf("tag %0h phase %0d outside [-0.25, 0.25)", d.tag, got.phase));
    end
    check_angle($sformatf("tag %0h phase (%0d, %0d)", d.tag, d.ip, d.qp), longint'(got.phase),
                clamp(angle_model(d.ip, d.qp, 1'b1), -16384.0, 16383.0));
    check_angle($sformatf("tag %0h freq (%0d, %0d)", d.tag, d.dot_sum, d.cross_sum),
                longint'(got.freq), clamp(
                angle_model(d.dot_sum, d.cross_sum, 1'b0), -32768.0, 32767.0));

    e_true = mag_model(d.ei, d.eq);
    l_true = mag_model(d.li, d.lq);
    check_mag($sformatf("tag %0h mag_e (%0d, %0d)", d.tag, d.ei, d.eq), longint'(got.mag_e),
              e_true);
    check_mag($sformatf("tag %0h mag_l (%0d, %0d)", d.tag, d.li, d.lq), longint'(got.mag_l),
              l_true);

    // The code error follows its rule exactly on the reported magnitudes
    code_exp = code_rule(longint'(got.mag_e), longint'(got.mag_l));
    checks++;
    if (longint'(got.code) != code_exp) begin
      fail($sformatf(
           "tag %0h code: got %0d, rule on |E| %0d |L| %0d gives %0d",
           d.tag,
           got.code,
           got.mag_e,
           got.mag_l,
           code_exp
           ));
    end

    // and stays within the spread of the magnitude tolerance of the exact ratio
    if (e_true + l_true > 4.0 * MagTol) begin
      code_true = clamp(32768.0 * (e_true - l_true) / (e_true + l_true), -32768.0, 32767.0);
      code_tol = 0.5 + 65536.0 * MagTol / (e_true + l_true - 2.0 * MagTol) + 1e-6;
      err = abs_real(real'(got.code) - code_true);
      checks++;
      if (err / code_tol > max_code_err) max_code_err = err / code_tol;
      if (err > code_tol) begin
        fail($sformatf(
             "tag %0h code: got %0d, exact %f (tolerance %f)", d.tag, got.code, code_true, code_tol
             ));
      end
    end else if (e_true + l_true == 0.0) begin
      checks++;
      if (got.code != 0) fail($sformatf("tag %0h code: got %0d at zero power", d.tag, got.code));
    end
  endtask

  // Output monitor
  always @(posedge clk) begin
    if (rst_n && valid_out) begin
      outputs++;
      if (sent_q.size() == 0) begin
        fail($sformatf("output with tag %0h and no update in flight", out_data.tag));
      end else begin
        check_update(sent_q.pop_front(), out_data, cycle);
      end
    end
  end

  // Stimulus
  task automatic send(discrim_in_t data, int unsigned gap);
    data.tag = next_tag;
    next_tag = next_tag + 1'b1;
    valid_in <= 1'b1;
    in_data  <= data;
    @(posedge clk);
    sent_q.push_back('{data: data, cycle: cycle});
    valid_in <= 1'b0;
    in_data  <= 'x;
    repeat (gap - 1) @(posedge clk);
  endtask

  function automatic logic signed [31:0] rand_value(int unsigned max_shift);
    return $signed($urandom()) >>> $urandom_range(max_shift, 0);
  endfunction

  function automatic logic signed [31:0] rand_small(int unsigned limit);
    return 32'(int'($urandom_range(2 * limit, 0)) - int'(limit));
  endfunction

  function automatic int unsigned rand_gap();
    return ($urandom_range(3, 0) == 0) ? 4 + $urandom_range(5, 1) : 4;
  endfunction

  function automatic discrim_in_t pairs(logic signed [31:0] v[8]);
    discrim_in_t d;
    d = '0;
    d.ip = v[0];
    d.qp = v[1];
    d.dot_sum = v[2];
    d.cross_sum = v[3];
    d.ei = v[4];
    d.eq = v[5];
    d.li = v[6];
    d.lq = v[7];
    return d;
  endfunction

  task automatic run_random(int unsigned count);
    logic signed [31:0] v[8];
    for (int unsigned n = 0; n < count; n++) begin
      for (int k = 0; k < 8; k++) v[k] = rand_value((n % 4 == 0) ? 0 : 31);
      send(pairs(v), rand_gap());
    end
  endtask

  task automatic run_small(int unsigned count);
    logic signed [31:0] v[8];
    for (int unsigned n = 0; n < count; n++) begin
      for (int k = 0; k < 8; k++) v[k] = rand_small((n % 2 == 0) ? 2 : 12);
      send(pairs(v), rand_gap());
    end
  endtask

  task automatic run_back_to_back(int unsigned count);
    logic signed [31:0] v[8];
    next_tag = 16'($urandom());
    for (int unsigned n = 0; n < count; n++) begin
      for (int k = 0; k < 8; k++) v[k] = rand_value(31);
      send(pairs(v), 4);
      if (n % 64 == 0) next_tag = 16'($urandom());
    end
  endtask

  // Every pair gets the same vector, except |L|, which gets the next one
  task automatic run_axes();
    logic signed [31:0] xs[$], ys[$];
    logic signed [31:0] v[8];
    longint amps[6] = '{1, 3, 1000, 1 << 20, 1 << 30, 32'h7fff_ffff};
    logic signed [31:0] edges[6] = '{32'sh8000_0000, 32'sh8000_0001, 32'sh7fff_ffff, -1, 0, 1};
    for (int a = 0; a < 6; a++) begin
      for (int k = 0; k < 32; k++) begin
        xs.push_back(32'(longint'($floor(real'(amps[a]) * $cos(2.0 * Pi * k / 32.0) + 0.5))));
        ys.push_back(32'(longint'($floor(real'(amps[a]) * $sin(2.0 * Pi * k / 32.0) + 0.5))));
      end
    end
    foreach (edges[a]) begin
      foreach (edges[b]) begin
        xs.push_back(edges[a]);
        ys.push_back(edges[b]);
      end
    end
    // Reflection of IP < 0 near the imaginary axis
    for (int k = 1; k < 8; k++) begin
      xs.push_back(-k);
      ys.push_back(32'h4000_0000);
      xs.push_back(-k);
      ys.push_back(-32'sh4000_0000);
    end
    for (int n = 0; n < xs.size(); n++) begin
      v[0] = xs[n];
      v[1] = ys[n];
      v[2] = xs[n];
      v[3] = ys[n];
      v[4] = xs[n];
      v[5] = ys[n];
      v[6] = xs[(n+1)%xs.size()];
      v[7] = ys[(n+1)%xs.size()];
      send(pairs(v), (n % 3 == 0) ? 5 : 4);
    end
  endtask

  // Zero power of each pair, a code error at and near +-1, and code errors
  // that fall exactly halfway between two LSBs
  task automatic run_zero(int unsigned count);
    logic signed [31:0] v[8];
    logic signed [31:0] big, tiny;
    for (int k = 0; k < 8; k++) v[k] = 0;
    send(pairs(v), 4);
    for (int k = 0; k < 8; k++) v[k] = rand_value(31);
    for (int d = 1; d < 16; d += 2) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        v[4] = 32'sh1_0000 + sign * d;
        v[5] = 0;
        v[6] = 0;
        v[7] = 32'sh1_0000 - sign * d;
        send(pairs(v), 4);
      end
    end
    for (int unsigned n = 0; n < count; n++) begin
      for (int k = 0; k < 8; k++) v[k] = rand_value(31);
      for (int p = 0; p < 4; p++) begin
        if ($urandom_range(2, 0) == 0) begin
          v[2*p]   = 0;
          v[2*p+1] = 0;
        end
      end
      send(pairs(v), rand_gap());
    end
    for (int unsigned n = 0; n < count; n++) begin
      big  = rand_value(8);
      tiny = rand_small(1);
      for (int k = 0; k < 4; k++) v[k] = rand_value(31);
      v[4] = (n % 2 == 0) ? big : tiny;
      v[5] = (n % 4 < 2) ? 0 : rand_small(1);
      v[6] = (n % 2 == 0) ? tiny : big;
      v[7] = (n % 4 < 2) ? rand_small(1) : 0;
      send(pairs(v), 4);
    end
  endtask

  // Constant tables against their definitions
  task automatic check_tables();
    real gain, cordic_gain;
    longint expected;
    for (int i = 0; i < 18; i++) begin
      expected = longint'($floor($atan(2.0 ** (-i)) / (2.0 * Pi) * 16777216.0 + 0.5));
      checks++;
      if (longint'(dut.u_cordic.AtanTable[i]) != expected) begin
        fail($sformatf(
             "atan table entry %0d: %0d, expected %0d", i, dut.u_cordic.AtanTable[i], expected));
      end
    end
    cordic_gain = 1.0;
    for (int i = 0; i < 18; i++) cordic_gain *= $sqrt(1.0 + 2.0 ** (-2 * i));
    gain = 0.0;
    for (int t = 0; t < 15; t++) begin
      gain += (dut.GainNeg[t] ? -1.0 : 1.0) * 2.0 ** (-dut.GainShift[t]);
    end
    checks++;
    if (abs_real(gain * cordic_gain - 1.0) > 2.0 ** (-40)) begin
      fail($sformatf("inverse gain %.15f, expected %.15f", gain, 1.0 / cordic_gain));
    end
  endtask

  initial begin
    string test;
    int unsigned count;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("COUNT=%d", count)) count = 1500;
    watchdog_cycles = 1000 + CyclesPerUpdate * count;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    check_tables();
    case (test)
      "random": run_random(count);
      "small": run_small(count);
      "axes": run_axes();
      "zero": run_zero(count / 5);
      "b2b": run_back_to_back(count);
      default: fail($sformatf("unknown test %s", test));
    endcase

    repeat (Latency + 8) @(posedge clk);
    if (sent_q.size() != 0) fail($sformatf("%0d updates without output", sent_q.size()));
    $display("%s: %0d updates, max error phase/freq %.3f LSB, magnitude %.3f LSB", test, outputs,
             max_angle_err, max_mag_err);
    $display("%s: code error against the exact ratio used %.3f of its tolerance", test,
             max_code_err);
    if (errors == 0 && outputs > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
