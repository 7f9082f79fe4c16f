// Directed checks of the gain unit's arithmetic pipeline against real arithmetic
`timescale 1ns / 1ps

module tb_gain_math;

  import lgn_track_pkg::*;
  import lgn_gain_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.3 clk = !clk;

  logic in_valid;
  op_t in_op;
  gfloat_t in_a, in_b, in_c;
  logic in_neg_p, in_neg_c;
  form_t in_form;
  logic out_valid;
  logic [OperandW-1:0] out_dst;
  gfloat_t out_value;
  logic [31:0] out_word;

  lgn_gain_fpu dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_op_i    (in_op),
      .in_dst_i   (7'd5),
      .in_a_i     (in_a),
      .in_b_i     (in_b),
      .in_c_i     (in_c),
      .in_neg_p_i (in_neg_p),
      .in_neg_c_i (in_neg_c),
      .in_form_i  (in_form),
      .out_valid_o(out_valid),
      .out_dst_o  (out_dst),
      .out_value_o(out_value),
      .out_word_o (out_word)
  );

  int checks = 0;
  int errors = 0;

  // Real conversions
  function automatic gfloat_t to_float(real value);
    gfloat_t f;
    real mag;
    int expo;
    f = FloatZero;
    if (value == 0.0) return f;
    mag = (value < 0.0) ? -value : value;
    expo = 0;
    while (mag / (2.0 ** expo) >= 16777216.0) expo++;
    while (mag / (2.0 ** expo) < 8388608.0) expo--;
    f.sign = value < 0.0;
    f.expo = ExpW'(expo);
    f.mant = MantW'($rtoi(mag / (2.0 ** expo)));
    return f;
  endfunction

  function automatic real to_real(gfloat_t f);
    real mag;
    int expo;
    expo = int'(f.expo);
    mag = real'(f.mant) * (2.0 ** expo);
    return f.sign ? -mag : mag;
  endfunction

  function automatic real log2r(real x);
    return $ln(x) / $ln(2.0);
  endfunction

  function automatic real absr(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // One operation through the pipeline
  task automatic run(input op_t op, input gfloat_t a, input gfloat_t b, input gfloat_t c,
                     input logic neg_p, input logic neg_c, output gfloat_t value,
                     output logic [31:0] word);
    @(negedge clk);
    in_valid = 1'b1;
    in_op = op;
    in_a = a;
    in_b = b;
    in_c = c;
    in_neg_p = neg_p;
    in_neg_c = neg_c;
    @(negedge clk);
    in_valid = 1'b0;
    while (!out_valid) @(negedge clk);
    value = out_value;
    word = out_word;
  endtask

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%s", what);
    end
  endfunction

  // Random real with a spread of exponents
  function automatic real random_real(int low, int high, bit allow_negative);
    real mant;
    int expo;
    mant = 1.0 + real'($urandom_range(0, 1000000)) / 1000000.0;
    expo = $urandom_range(0, high - low) + low;
    if (allow_negative && $urandom_range(0, 1)) mant = -mant;
    return mant * (2.0 ** expo);
  endfunction

  task automatic test_fma(int count);
    gfloat_t value;
    logic [31:0] word;
    real a, b, c, want, got, scale;
    for (int i = 0; i < count; i++) begin
      a = random_real(-60, 20, 1);
      b = random_real(-60, 20, 1);
      c = ($urandom_range(0, 3) == 0) ? 0.0 : random_real(-80, 30, 1);
      if ($urandom_range(0, 7) == 0) c = -a * b * (1.0 + real'($urandom_range(0, 100)) * 1.0e-6);
      run(UopFma, to_float(a), to_float(b), to_float(c), 1'b0, 1'b0, value, word);
      want = to_real(to_float(a)) * to_real(to_float(b)) + to_real(to_float(c));
      got = to_real(value);
      scale = absr(to_real(to_float(a)) * to_real(to_float(b))) + absr(to_real(to_float(c)));
      check(absr(got - want) <= scale * (2.0 ** -22),
            $sformatf("fma %g * %g + %g: got %g, want %g", a, b, c, got, want));
      run(UopFma, to_float(a), to_float(b), to_float(c), 1'b1, 1'b1, value, word);
      got = to_real(value);
      check(absr(got + want) <= scale * (2.0 ** -22),
            $sformatf("fma negated %g * %g + %g: got %g, want %g", a, b, c, got, -want));
    end
  endtask

  task automatic test_functions(int count);
    gfloat_t value;
    logic [31:0] word;
    real x, got, want;
    for (int i = 0; i < count; i++) begin
      x = random_real(-60, 60, 0);
      run(UopLog, to_float(x), FloatZero, FloatZero, 1'b0, 1'b0, value, word);
      got = to_real(value);
      want = log2r(to_real(to_float(x)));
      check(absr(got - want) <= 1.0e-4, $sformatf("log2 %g: got %g, want %g", x, got, want));

      x = real'($urandom_range(0, 2000000)) / 20000.0 - 50.0;
      run(UopExp, to_float(x), FloatZero, FloatZero, 1'b0, 1'b0, value, word);
      got = to_real(value);
      want = 2.0 ** to_real(to_float(x));
      check(absr(got / want - 1.0) <= 1.0e-4, $sformatf("exp2 %g: got %g, want %g", x, got, want));

      x = random_real(-60, 60, 0);
      run(UopRcpSeed, to_float(x), FloatZero, FloatZero, 1'b0, 1'b0, value, word);
      got = to_real(value);
      want = 1.0 / to_real(to_float(x));
      check(absr(got / want - 1.0) <= 2.0 ** -12,
            $sformatf("reciprocal seed %g: got %g, want %g", x, got, want));

      run(UopRsqSeed, to_float(x), FloatZero, FloatZero, 1'b0, 1'b0, value, word);
      got = to_real(value);
      want = 1.0 / $sqrt(to_real(to_float(x)));
      check(absr(got / want - 1.0) <= 2.0 ** -12,
            $sformatf("root seed %g: got %g, want %g", x, got, want));
    end
    run(UopLog, FloatZero, FloatZero, FloatZero, 1'b0, 1'b0, value, word);
    check(to_real(value) == -512.0, "log2 of zero is -512");
    run(UopRsqSeed, FloatZero, FloatZero, FloatZero, 1'b0, 1'b0, value, word);
    check(to_real(value) == 0.0, "root seed of zero is zero");
  endtask

  task automatic test_conversions(int count);
    gfloat_t value;
    logic [31:0] word;
    real g, got, want;
    int x, m, expect_x;
    for (int i = 0; i < count; i++) begin
      // Gain word
      g = random_real(-75, 2, 0);
      run(UopToGain, to_float(g), FloatZero, FloatZero, 1'b0, 1'b0, value, word);
      g = to_real(to_float(g));
      m = word[15:0];
      x = word[21:16];
      expect_x = $ceil(-log2r(g)) - 1;
      if (expect_x < 0) expect_x = 0;
      if (expect_x > 63) expect_x = 63;
      want = g * (2.0 ** (16 + expect_x));
      if (want > 65535.0) want = 65535.0;
      check(x == expect_x && absr(real'(m) - want) <= 0.5 + 1.0e-9,
            $sformatf("gain word of %g: got m %0d x %0d, want m %0.2f x %0d", g, m, x, want,
                      expect_x));

      // Interval request
      g = real'($urandom_range(0, 300000)) / 1000.0;
      run(UopToInt, to_float(g), FloatZero, FloatZero, 1'b0, 1'b0, value, word);
      want = $floor(to_real(to_float(g)));
      if (want < 1.0) want = 1.0;
      if (want > 200.0) want = 200.0;
      check(real'(word) == want, $sformatf("interval of %g: got %0d, want %0.0f", g, word, want));

      // Hz word
      g = real'($urandom_range(0, 300000)) / 1000.0;
      run(UopToHz, to_float(g), FloatZero, FloatZero, 1'b0, 1'b0, value, word);
      want = $floor(to_real(to_float(g)) * 256.0 + 0.5);
      if (want > 65535.0) want = 65535.0;
      check(real'(word) == want, $sformatf("Hz word of %g: got %0d, want %0.0f", g, word, want));

      // Log word
      g = real'($urandom_range(0, 400000)) / 1000.0 - 200.0;
      run(UopToLog, to_float(g), FloatZero, FloatZero, 1'b0, 1'b0, value, word);
      want = $floor(to_real(to_float(g)) * 256.0);
      if (want > 32767.0) want = 32767.0;
      if (want < -32768.0) want = -32768.0;
      got = real'($signed(word[15:0]));
      check(absr(got - want) <= 1.0, $sformatf("log word of %g: got %g, want %g", g, got, want));

      // Comparisons
      g = random_real(-10, 10, 1);
      want = random_real(-10, 10, 1);
      run(UopMax, to_float(g), to_float(want), FloatZero, 1'b0, 1'b0, value, word);
      check(to_real(value) == ((g > want) ? to_real(to_float(g)) : to_real(to_float(want))),
            $sformatf("max of %g and %g: got %g", g, want, to_real(value)));
      run(UopCmpLe, to_float(g), to_float(want), FloatZero, 1'b0, 1'b0, value, word);
      check(word[0] == (absr(to_real(to_float(g))) <= absr(to_real(to_float(want)))),
            $sformatf("compare |%g| <= |%g|: got %0d", g, want, word[0]));
    end
  endtask

  // Loads of unnormalized parameters
  task automatic test_loads(int count);
    gfloat_t raw, value;
    logic [31:0] word;
    real want;
    for (int i = 0; i < count; i++) begin
      raw.sign = $urandom_range(0, 1);
      raw.mant = MantW'($urandom_range(0, 65535) >> $urandom_range(0, 15));
      raw.expo = ExpW'($signed($urandom_range(0, 80)) - 40);
      run(UopLoad, raw, FloatZero, FloatZero, 1'b0, 1'b0, value, word);
      want = to_real(raw);
      check(to_real(value) == want && (value.mant == '0 || value.mant[MantW-1]),
            $sformatf("load %g: got %g", want, to_real(value)));
    end
  endtask

  initial begin
    string test;
    in_valid = 1'b0;
    in_op = UopFma;
    in_a = FloatZero;
    in_b = FloatZero;
    in_c = FloatZero;
    in_neg_p = 1'b0;
    in_neg_c = 1'b0;
    in_form = FormPll3;
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (test == "all" || test == "fma") test_fma(400);
    if (test == "all" || test == "functions") test_functions(400);
    if (test == "all" || test == "conversions") test_conversions(400);
    if (test == "all" || test == "loads") test_loads(200);
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

  // Watchdog
  initial begin
    #2_000_000;
    $error("watchdog expired");
    $finish;
  end

endmodule
