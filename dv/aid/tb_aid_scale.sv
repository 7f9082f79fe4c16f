// Unit testbench of lgn_aid_scale at the three widths that channel control uses
`timescale 1ns / 1ps

module tb_aid_scale;

  localparam longint K = 801_820_193;
  localparam int unsigned Values = 20_000;
  localparam int unsigned WatchdogCycles = 3 * Values;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid = 1'b0;
  logic signed [39:0] in40;
  logic signed [31:0] in32;
  logic signed [48:0] in49;
  logic valid40, valid32, valid49;
  logic signed [39:0] out40;
  logic signed [31:0] out32;
  logic signed [48:0] out49;

  always #1.3 clk = !clk;

  lgn_aid_scale #(.Width(40)) u_scale40 (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .value_i(in40),
      .valid_o(valid40),
      .value_o(out40)
  );

  lgn_aid_scale #(.Width(32)) u_scale32 (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .value_i(in32),
      .valid_o(valid32),
      .value_o(out32)
  );

  lgn_aid_scale #(.Width(49)) u_scale49 (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .value_i(in49),
      .valid_o(valid49),
      .value_o(out49)
  );

  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  function automatic longint scale(longint x);
    logic signed [127:0] p = 128'(x) * 128'(K) + (128'(1) << 29);
    return longint'(p >>> 30);
  endfunction

  longint sent40[$], sent32[$], sent49[$];

  // Extremes first, then random values of every magnitude
  function automatic longint pick(int n, int width);
    longint top = longint'(1) << (width - 1);
    case (n)
      0: return 0;
      1: return 1;
      2: return -1;
      3: return top - 1;
      4: return -top;
      5: return -3;
      default: begin
        longint v = {$urandom(), $urandom()};
        int bits = $urandom_range(1, width);
        v = v & ((longint'(1) << bits) - 1);
        if (bits == width && v >= top) v = v - (top << 1);
        else if ($urandom_range(0, 1)) v = -v;
        return v;
      end
    endcase
  endfunction

  always @(posedge clk) begin
    if (valid40) begin
      automatic longint x = sent40.pop_front();
      check(out40 == 40'(scale(x)), $sformatf("40 bits: %0d gave %0d", x, out40));
    end
    if (valid32) begin
      automatic longint x = sent32.pop_front();
      check(out32 == 32'(scale(x)), $sformatf("32 bits: %0d gave %0d", x, out32));
    end
    if (valid49) begin
      automatic longint x = sent49.pop_front();
      check(out49 == 49'(scale(x)), $sformatf("49 bits: %0d gave %0d", x, out49));
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int n = 0; n < Values; n++) begin
      automatic longint a = pick(n, 40), b = pick(n, 32), c = pick(n, 49);
      valid <= $urandom_range(0, 3) != 0 || n < 8;
      in40 <= 40'(a);
      in32 <= 32'(b);
      in49 <= 49'(c);
      @(posedge clk);
      if (valid) begin
        sent40.push_back(a);
        sent32.push_back(b);
        sent49.push_back(c);
      end
    end
    valid <= 1'b0;
    repeat (8) @(posedge clk);
    check(sent40.size() == 0 && sent32.size() == 0 && sent49.size() == 0, "every value came out");
    check(checks > 3 * Values / 2, "values checked");
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
