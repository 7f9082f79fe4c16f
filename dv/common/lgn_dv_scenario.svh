// Functions that tie a channel setup to a front-end signal

class lgn_scenario;
  // Signal at `doppler_hz` with the code phase `code_phase` (chips) at the current sample
  static function lgn_signal make_signal(string name, int band, lgn_code data, lgn_code pilot,
                                         real if_cps, real doppler_hz, real code_phase,
                                         real amplitude);
    lgn_signal s;
    s = new(name, band);
    s.data = data;
    s.pilot = pilot;
    s.if_cps = if_cps;
    s.chip_cps = lgn_band_info::chip_hz[band] / LgnSampleRate;
    s.code_per_carrier = lgn_band_info::chip_hz[band] / lgn_band_info::carrier_hz[band];
    s.carrier_cps = if_cps + doppler_hz / LgnSampleRate;
    s.code_phase = code_phase;
    s.amplitude = amplitude;
    s.pilot_quadrature = (band == 1);
    s.pilot_share = (data == null) ? 1.0 : ((pilot == null) ? 0.0 : 0.5);
    return s;
  endfunction

  // Memory code or LFSR source of one component
  static function void set_comp(lgn_comp_setup comp, lgn_code code, int unsigned mem_base,
                                int unsigned sec_base);
    if (code == null) begin
      comp.src = 0;
      return;
    end
    if (code.lfsr != null) comp.use_lfsr(code.lfsr);
    else begin
      comp.src = 2;
      comp.mem_base = mem_base;
    end
    comp.boc = code.boc;
    comp.sec_len = code.sec_length;
    comp.sec_base = sec_base;
  endfunction

  // Channel that follows `s` from sample index `start_index`; raw sample k = index + `lag`,
  // and the front end is now at raw sample `now`
  static function lgn_chan_setup follow(lgn_signal s, int unsigned chan, longint start_index,
                                        longint lag, longint now, longint if_word,
                                        int unsigned early = 4, int unsigned very_early = 8);
    lgn_chan_setup c;
    real code_phase, ve, carrier;
    longint code_word, aiding, frequency;
    logic signed [127:0] product;
    c = new(chan);
    c.band = s.band;
    c.code_len = (s.data != null) ? s.data.chip_count : s.pilot.chip_count;
    c.early = early;
    c.very_early = very_early;
    c.code_ratio = lgn_band_info::code_ratio(s.band);
    c.start_index = start_index;
    code_phase = s.code_phase_ahead(start_index + lag - now);
    carrier = s.carrier_cps + s.carrier_rate * real'(start_index + lag - now);
    frequency = lgn_band_info::word48(carrier);
    c.carr_freq = frequency;
    c.carr_rate = 0;
    product = 128'(frequency - if_word) * $signed(128'(c.code_ratio));
    aiding = longint'(product >>> 30);
    code_word = lgn_band_info::word48(s.code_rate()) - aiding;
    c.code_freq = code_word;
    ve = code_phase + real'(very_early) / 8.0;
    ve = ve - real'(c.code_len) * $floor(ve / real'(c.code_len));
    c.chip = $unsigned(int'($floor(ve)));
    c.code_frac = longint'($floor((ve - $floor(ve)) * 281474976710656.0));
    return c;
  endfunction
endclass

// Register form of a loop gain G = m 2^-(16 + x)
function automatic logic [31:0] gain_word(real gain);
  int x;
  int m;
  x = int'($ceil(-$ln(gain) / $ln(2.0))) - 1;
  if (x < 0) x = 0;
  m = int'($floor(gain * $pow(2.0, 16 + x) + 0.5));
  if (m > 65535) m = 65535;
  return {10'd0, 6'(x), 16'(m)};
endfunction
