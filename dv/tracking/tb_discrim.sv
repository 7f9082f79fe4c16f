// lgn_discrim against the real-arithmetic model over the whole input range
module tb_discrim;

  import lgn_pkg::*;
  import trk_model_pkg::*;
  import trk_plant_pkg::trk_random;

  localparam int Latency = 63;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid_in = 1'b0;
  discrim_in_t in_word = '0;
  logic valid_out;
  discrim_out_t out_word;

  always #1.302ns clk = ~clk;

  lgn_discrim dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid_in),
      .in_i   (in_word),
      .valid_o(valid_out),
      .out_o  (out_word)
  );

  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  int vectors = 2000;
  int watchdog_cycles = 200000;

  discrim_in_t sent[$];
  longint sent_cycle[$];
  real worst_phase = 0.0;
  real worst_freq = 0.0;
  real worst_mag = 0.0;
  int saturated_phase = 0;
  int saturated_freq = 0;
  int zero_power = 0;

  trk_random rng;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Operand of a given class
  function automatic logic signed [31:0] operand(int kind);
    longint unsigned r = rng.next();
    case (kind)
      0: return 32'(r);
      1: return 32'($signed(r[4:0]) - 16);
      2: return '0;
      3: return r[0] ? 32'h8000_0000 : 32'h7FFF_FFFF;
      4: return 32'($signed(r[23:0]));
      default: return 32'($signed(r[12:0]));
    endcase
  endfunction

  function automatic discrim_in_t random_input(int index);
    discrim_in_t word;
    int kind = int'(rng.next() % 6);
    word.tag = 16'(index);
    word.ip = operand(kind);
    word.qp = operand(int'(rng.next() % 6));
    word.cross_sum = operand(kind);
    word.dot_sum = operand(int'(rng.next() % 6));
    word.ei = operand(kind);
    word.eq = operand(int'(rng.next() % 6));
    word.li = operand(int'(rng.next() % 6));
    word.lq = operand(kind);
    return word;
  endfunction

  // Directed corners first
  function automatic discrim_in_t corner(int index);
    discrim_in_t word = '0;
    word.tag = 16'(index);
    case (index)
      0: ;
      1: begin word.ip = 0; word.qp = 5; word.dot_sum = -1000; word.cross_sum = 0; end
      2: begin word.ip = 0; word.qp = -5; word.dot_sum = -1000; word.cross_sum = -1; end
      3: begin word.ip = -100; word.qp = 0; word.dot_sum = 1000; word.cross_sum = 1; end
      4: begin word.ip = 32'h8000_0000; word.qp = 32'h8000_0000; word.dot_sum = 32'h8000_0000;
        word.cross_sum = 32'h8000_0000; word.ei = 32'h8000_0000; word.eq = 32'h8000_0000; end
      5: begin word.li = 32'h8000_0000; word.lq = 32'h8000_0000; word.ei = 1; end
      6: begin word.ei = 7; word.eq = -3; word.li = 7; word.lq = 3; end
      7: begin word.ip = 1; word.qp = -1; word.cross_sum = 1; word.dot_sum = 1; word.ei = 1; end
      8: begin word.ip = -1; word.qp = -1; word.cross_sum = -1; word.dot_sum = -1; word.li = -1; end
      9: begin word.ip = 32'h7FFF_FFFF; word.qp = 1; word.dot_sum = 32'h8000_0000; word.cross_sum = 1; end
      10: begin word.ip = 3; word.qp = 32'h7FFF_FFFF; word.ei = 32'h7FFF_FFFF; word.eq = 32'h7FFF_FFFF;
        word.li = 32'h7FFF_FFFF; word.lq = 32'h7FFF_FFFE; end
      default: ;
    endcase
    return word;
  endfunction

  function automatic void compare(discrim_in_t in_sent, discrim_out_t got);
    real want, err;
    real mag_e_real, mag_l_real;
    int code_want;

    check(got.tag == in_sent.tag, $sformatf("tag %0d, expected %0d", got.tag, in_sent.tag));

    want = discrim_phase(longint'(in_sent.ip), longint'(in_sent.qp));
    err = real'(got.phase) - want;
    err = (err < 0.0) ? -err : err;
    if (err > worst_phase) worst_phase = err;
    if (want >= 16383.0 || want <= -16384.0) saturated_phase++;
    check(err <= 1.0, $sformatf("phase %0d, model %f (ip %0d qp %0d)", got.phase, want, in_sent.ip,
                                in_sent.qp));

    want = discrim_freq(longint'(in_sent.cross_sum), longint'(in_sent.dot_sum));
    err = real'(got.freq) - want;
    err = (err < 0.0) ? -err : err;
    if (err > worst_freq) worst_freq = err;
    if (want >= 32767.0 || want <= -32768.0) saturated_freq++;
    check(err <= 1.0, $sformatf("freq %0d, model %f (cross %0d dot %0d)", got.freq, want,
                                in_sent.cross_sum, in_sent.dot_sum));

    mag_e_real = discrim_mag(longint'(in_sent.ei), longint'(in_sent.eq));
    mag_l_real = discrim_mag(longint'(in_sent.li), longint'(in_sent.lq));
    err = real'(got.mag_e) - mag_e_real;
    err = (err < 0.0) ? -err : err;
    if (err > worst_mag) worst_mag = err;
    check(err <= 1.0, $sformatf("mag_e %0d, model %f", got.mag_e, mag_e_real));
    err = real'(got.mag_l) - mag_l_real;
    err = (err < 0.0) ? -err : err;
    if (err > worst_mag) worst_mag = err;
    check(err <= 1.0, $sformatf("mag_l %0d, model %f", got.mag_l, mag_l_real));

    code_want = discrim_code(longint'(got.mag_e), longint'(got.mag_l));
    check(int'(got.code) == code_want, $sformatf("code %0d, model %0d (mag_e %0d mag_l %0d)",
                                                 got.code, code_want, got.mag_e, got.mag_l));

    if (in_sent.ip == 0 && in_sent.qp == 0 && in_sent.cross_sum == 0 && in_sent.dot_sum == 0
        && in_sent.ei == 0 && in_sent.eq == 0 && in_sent.li == 0 && in_sent.lq == 0) begin
      zero_power++;
      check(got.phase == 0 && got.freq == 0 && got.code == 0 && got.mag_e == 0 && got.mag_l == 0,
            "zero power gives zero outputs");
    end
  endfunction

  // Output monitor
  always @(posedge clk) begin
    if (rst_n && valid_in) begin
      sent.push_back(in_word);
      sent_cycle.push_back(cycle);
    end
    if (rst_n && valid_out) begin
      if (sent.size() == 0) begin
        check(0, "output without an input");
      end else begin
        check(cycle - sent_cycle[0] == Latency,
              $sformatf("latency %0d cycles", cycle - sent_cycle[0]));
        compare(sent.pop_front(), out_word);
        void'(sent_cycle.pop_front());
      end
    end
  end

  initial begin
    void'($value$plusargs("VECTORS=%d", vectors));
    rng = new(64'd5);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int i = 0; i < vectors; i++) begin
      in_word <= (i <= 10) ? corner(i) : random_input(i);
      valid_in <= 1'b1;
      @(posedge clk);
      valid_in <= 1'b0;
      in_word <= random_input(i + 100000);
      repeat (3 + ((i % 7 == 0) ? int'(rng.next() % 5) : 0)) @(posedge clk);
    end

    repeat (Latency + 10) @(posedge clk);
    check(sent.size() == 0, $sformatf("%0d updates without output", sent.size()));
    $display("discrim: worst phase %0.3f LSB, freq %0.3f LSB, magnitude %0.3f LSB", worst_phase,
             worst_freq, worst_mag);
    $display("discrim: %0d saturated phases, %0d saturated frequencies, %0d zero-power updates",
             saturated_phase, saturated_freq, zero_power);
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
