// Front-end model: satellite signals, noise and interference, 4-bit I/Q

// Band constants
class lgn_band_info;
  static real carrier_hz[LgnNumBands] = '{1575.42e6, 1176.45e6};
  static real chip_hz[LgnNumBands] = '{1.023e6, 10.23e6};

  static function int unsigned code_ratio(int band);
    return int'($floor(chip_hz[band] / carrier_hz[band] * 1073741824.0 + 0.5));
  endfunction

  static function longint word48(real cycles_per_sample);
    return longint'($floor(cycles_per_sample * 281474976710656.0 + 0.5));
  endfunction
endclass

class lgn_signal;
  string       name;
  int          band;
  lgn_code     data;  // null when absent
  lgn_code     pilot;  // null when absent
  bit          pilot_quadrature;
  real         pilot_share;

  // state at the current sample
  real         carrier_cps;
  real         carrier_rate;
  real         carrier_phase;
  real         code_phase;

  real         if_cps;
  real         chip_cps;  // chips per sample without Doppler
  real         code_per_carrier;
  real         amplitude;

  int unsigned bit_epochs;
  bit          data_bits                                     [];

  // Carrier and code on a line-of-sight trajectory instead of the fixed rate
  lgn_trajectory traj;
  real traj_scale;  // carrier frequency over L1
  real traj_delay_s;
  longint traj_sample;
  real traj_phase0;
  real traj_code0;

  function new(string name, int band);
    this.name = name;
    this.band = band;
    pilot_quadrature = 0;
    pilot_share = 0.5;
    carrier_rate = 0.0;
    carrier_phase = 0.0;
    code_phase = 0.0;
    bit_epochs = 0;
    amplitude = 1.0;
    traj = null;
  endfunction

  // From the present sample on, the Doppler of this band is `t` scaled from L1, seen
  // `delay_s` late; the present carrier and code phases are kept
  function void follow_trajectory(lgn_trajectory t, real delay_s);
    traj = t;
    traj_scale = lgn_band_info::carrier_hz[band] / lgn_band_info::carrier_hz[0];
    traj_delay_s = delay_s;
    traj_sample = 0;
    traj_phase0 = carrier_phase - traj_scale * traj.l1_cycles(-delay_s);
    traj_code0 = code_phase - code_per_carrier * traj_scale * traj.l1_cycles(-delay_s);
    set_from_trajectory();
  endfunction

  function real traj_time(longint sample);
    return real'(sample) / LgnSampleRate - traj_delay_s;
  endfunction

  // Carrier phase in cycles, not wrapped, `samples` after the present one
  function real traj_carrier_phase(longint samples);
    longint n;
    n = traj_sample + samples;
    return traj_phase0 + if_cps * real'(n) + traj_scale * traj.l1_cycles(traj_time(n));
  endfunction

  function real traj_carrier_cps(longint samples);
    return if_cps + traj_scale * traj.doppler_hz(traj_time(traj_sample + samples)) / LgnSampleRate;
  endfunction

  function real traj_code_phase(longint samples);
    longint n;
    n = traj_sample + samples;
    return traj_code0 + chip_cps * real'(n) +
        code_per_carrier * traj_scale * traj.l1_cycles(traj_time(n));
  endfunction

  function void set_from_trajectory();
    real phase;
    phase = traj_carrier_phase(0);
    carrier_phase = phase - $floor(phase);
    carrier_cps = traj_carrier_cps(0);
    carrier_rate = traj_scale * traj.rate_hz_s(traj_time(traj_sample)) /
        (LgnSampleRate * LgnSampleRate);
    code_phase = traj_code_phase(0);
  endfunction

  function real code_rate();
    return chip_cps + (carrier_cps - if_cps) * code_per_carrier;
  endfunction

  // Code phase after `samples` more samples at the present rates
  function real code_phase_ahead(longint samples);
    if (traj != null) return traj_code_phase(samples);
    return code_phase + code_rate() * real'(samples) +
        0.5 * carrier_rate * code_per_carrier * real'(samples) * real'(samples - 1);
  endfunction

  function real carrier_phase_ahead(longint samples);
    if (traj != null) return traj_carrier_phase(samples);
    return carrier_phase + carrier_cps * real'(samples) +
        0.5 * carrier_rate * real'(samples) * real'(samples - 1);
  endfunction

  function int data_symbol();
    longint epoch;
    longint symbol;
    longint count;
    count = longint'(data_bits.size());
    if (bit_epochs == 0 || count == 0) return 1;
    epoch  = longint'($floor(code_phase / real'(data.chip_count)));
    symbol = (epoch / longint'(bit_epochs)) % count;
    return data_bits[symbol] ? -1 : 1;
  endfunction

  // `clock_s` is the receiver clock error, which moves the carrier seen
  function void value(output real re, output real im, input real clock_s = 0.0);
    real in_phase, quadrature, cosine, sine, phase;
    in_phase   = 0.0;
    quadrature = 0.0;
    if (data != null) in_phase = $sqrt(1.0 - pilot_share) * data_symbol() * data.value(code_phase);
    if (pilot != null) begin
      if (pilot_quadrature) quadrature = $sqrt(pilot_share) * pilot.value(code_phase);
      else in_phase -= $sqrt(pilot_share) * pilot.value(code_phase);
    end
    phase = carrier_phase + lgn_band_info::carrier_hz[band] * clock_s;
    cosine = $cos(2.0 * LgnPi * phase);
    sine = $sin(2.0 * LgnPi * phase);
    re = amplitude * (in_phase * cosine - quadrature * sine);
    im = amplitude * (in_phase * sine + quadrature * cosine);
  endfunction

  function void advance();
    if (traj != null) begin
      traj_sample++;
      set_from_trajectory();
      return;
    end
    code_phase += code_rate();
    carrier_phase += carrier_cps;
    carrier_phase -= $floor(carrier_phase);
    carrier_cps += carrier_rate;
  endfunction
endclass

// A CW tone, fixed or swept linearly from freq_cps towards sweep_to_cps
class lgn_cw_tone;
  real freq_cps;
  real amplitude;
  real phase;
  real rate_cps;  // frequency change per sample, zero for a fixed tone
  real sweep_to_cps;

  function new();
    rate_cps = 0.0;
    sweep_to_cps = 0.0;
  endfunction

  function void sweep(real from_cps, real to_cps, real hz_per_s);
    freq_cps = from_cps;
    sweep_to_cps = to_cps;
    rate_cps = ((to_cps >= from_cps) ? hz_per_s : -hz_per_s) / (LgnSampleRate * LgnSampleRate);
  endfunction

  function void advance();
    phase += freq_cps;
    phase -= $floor(phase);
    if (rate_cps != 0.0) begin
      freq_cps += rate_cps;
      if ((rate_cps > 0.0) ? (freq_cps >= sweep_to_cps) : (freq_cps <= sweep_to_cps)) begin
        freq_cps = sweep_to_cps;
        rate_cps = 0.0;
      end
    end
  endfunction
endclass

class lgn_band_front_end;
  lgn_signal signals[$];
  lgn_cw_tone tones[$];
  real noise_sigma;
  real dc_i, dc_q;
  real scale;
  real clock_s;  // receiver clock error at the present sample

  // pulses of `pulse_width` samples every `pulse_period` samples from `pulse_first`
  longint pulse_first;
  int unsigned pulse_period;
  int unsigned pulse_width;
  real pulse_amplitude;

  function new();
    noise_sigma = 0.0;
    dc_i = 0.0;
    dc_q = 0.0;
    scale = 1.0;
    clock_s = 0.0;
    pulse_period = 0;
    pulse_width = 0;
    pulse_first = 0;
    pulse_amplitude = 0.0;
  endfunction

  function bit in_pulse(longint k);
    if (pulse_period == 0 || k < pulse_first) return 0;
    return ((k - pulse_first) % pulse_period) < pulse_width;
  endfunction

  static function int quantize(real x);
    real r;
    r = (x >= 0.0) ? $floor(x + 0.5) : -$floor(-x + 0.5);
    if (r > 7.0) return 7;
    if (r < -8.0) return -8;
    return int'(r);
  endfunction

  function void next(longint k, lgn_rng rng, output logic signed [3:0] i_out,
                     output logic signed [3:0] q_out);
    real re, im, sig_re, sig_im;
    re = dc_i;
    im = dc_q;
    foreach (signals[s]) begin
      signals[s].value(sig_re, sig_im, clock_s);
      re += sig_re;
      im += sig_im;
      signals[s].advance();
    end
    foreach (tones[t]) begin
      re += tones[t].amplitude * $cos(2.0 * LgnPi * tones[t].phase);
      im += tones[t].amplitude * $sin(2.0 * LgnPi * tones[t].phase);
      tones[t].advance();
    end
    if (in_pulse(k)) begin
      re += pulse_amplitude;
      im -= pulse_amplitude;
    end
    if (noise_sigma > 0.0) begin
      re += noise_sigma * rng.gauss();
      im += noise_sigma * rng.gauss();
    end
    i_out = 4'(quantize(re * scale));
    q_out = 4'(quantize(im * scale));
  endfunction
endclass

// Both bands, with the history of every sample driven
class lgn_front_end;
  lgn_band_front_end band[LgnNumBands];
  lgn_rng rng;
  longint count;
  logic signed [3:0] hist_i[LgnNumBands][$];
  logic signed [3:0] hist_q[LgnNumBands][$];
  lgn_oscillator osc;  // null for an ideal clock

  function new(longint unsigned seed);
    rng = new(seed);
    osc = null;
    foreach (band[b]) band[b] = new();
    count = 0;
  endfunction

  // Noise sigma for a unit-amplitude signal at `cn0_dbhz`
  static function real sigma_for_cn0(real amplitude, real cn0_dbhz);
    return amplitude * $sqrt(LgnSampleRate / (2.0 * $pow(10.0, cn0_dbhz / 10.0)));
  endfunction

  function void next(output logic signed [3:0] i_out[LgnNumBands],
                     output logic signed [3:0] q_out[LgnNumBands]);
    if (osc != null) osc.advance();
    foreach (band[b]) begin
      band[b].clock_s = (osc != null) ? osc.bias_s : 0.0;
      band[b].next(count, rng, i_out[b], q_out[b]);
      hist_i[b].push_back(i_out[b]);
      hist_q[b].push_back(q_out[b]);
    end
    count++;
  endfunction
endclass
