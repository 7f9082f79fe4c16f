// Input conditioning of one band: DC removal, pulse blanking, re-quantization

class lgn_cond_model;
  bit dc_en;
  bit mag_en;
  bit pow_en;
  int unsigned dc_shift;
  int unsigned gain;
  int unsigned blank_mag;
  int unsigned blank_pow;
  int unsigned blank_hold;

  longint dc[2];
  longint dc_before[2];
  longint power[8];
  int unsigned hold;
  longint blank_count;

  // AGC statistics: working counts and the registers of the last finished window
  int unsigned agc_window;
  int unsigned agc_thresh;
  int unsigned agc_count;
  int unsigned agc_hist[8];
  int unsigned agc_above;
  int unsigned agc_seq;
  int unsigned agc_hist_q[8];
  int unsigned agc_above_q;

  function new();
    reset();
  endfunction

  function void reset();
    dc_en = 0;
    mag_en = 0;
    pow_en = 0;
    dc_shift = 12;
    gain = 16;
    blank_mag = 0;
    blank_pow = 0;
    blank_hold = 0;
    dc = '{0, 0};
    dc_before = '{0, 0};
    foreach (power[k]) power[k] = 0;
    hold = 0;
    blank_count = 0;
    agc_window = 0;
    agc_thresh = 0;
    agc_count = 0;
    agc_above = 0;
    agc_seq = 0;
    agc_above_q = 0;
    foreach (agc_hist[b]) begin
      agc_hist[b]   = 0;
      agc_hist_q[b] = 0;
    end
  endfunction

  function void agc_step(longint x_i, longint x_q);
    longint mag[2];
    if (agc_window == 0) return;
    mag[0] = magnitude(x_i);
    mag[1] = magnitude(x_q);
    foreach (mag[c]) begin
      agc_hist[(mag[c]>7)?7 : mag[c]]++;
      if (mag[c] >= longint'(agc_thresh)) agc_above++;
    end
    agc_count++;
    if (agc_count == agc_window) begin
      agc_hist_q  = agc_hist;
      agc_above_q = agc_above;
      agc_seq++;
      agc_count = 0;
      agc_above = 0;
      foreach (agc_hist[b]) agc_hist[b] = 0;
    end
  endfunction

  static function longint magnitude(longint x);
    return (x < 0) ? -x : x;
  endfunction

  // back_to_back marks a strobe in the cycle right after the previous one
  function void step(logic signed [3:0] in_i, logic signed [3:0] in_q,
                     output logic signed [3:0] out_i, output logic signed [3:0] out_q,
                     input bit back_to_back = 0);
    longint x[2], e[2], d[2], y[2];
    longint mag, window;
    bit trigger, blank;
    x[0] = longint'(in_i);
    x[1] = longint'(in_q);
    agc_step(x[0], x[1]);

    // DC removal
    // A strobe in the next cycle meets the estimate from before the previous
    // sample's update, and its own update replaces that one
    for (int c = 0; c < 2; c++) begin
      longint base;
      base         = back_to_back ? dc_before[c] : dc[c];
      dc_before[c] = dc[c];
      e[c]       = x[c] * 65536 - (dc_en ? base : 0);
      d[c]       = e[c] >>> 12;
      dc[c]      = dc_en ? base + (e[c] >>> dc_shift) : 0;
    end

    // blanking on magnitude and on the power of the last eight samples
    mag = magnitude(d[0]) + magnitude(d[1]);
    for (int k = 7; k > 0; k--) power[k] = power[k-1];
    power[0] = d[0] * d[0] + d[1] * d[1];
    window   = 0;
    foreach (power[k]) window += power[k];
    trigger = (mag_en && mag > longint'(blank_mag)) || (pow_en && window > longint'(blank_pow));
    blank   = (mag_en || pow_en) && (trigger || hold > 0);
    if (!(mag_en || pow_en)) hold = 0;
    else if (trigger) hold = blank_hold;
    else if (hold > 0) hold--;
    if (blank) begin
      d[0] = 0;
      d[1] = 0;
      blank_count++;
    end

    // re-quantization, rounding half up
    for (int c = 0; c < 2; c++) begin
      y[c] = (d[c] * longint'(gain) + 128) >>> 8;
      if (y[c] > 7) y[c] = 7;
      if (y[c] < -8) y[c] = -8;
    end
    out_i = 4'(y[0]);
    out_q = 4'(y[1]);
  endfunction
endclass
