// Inertial aiding source and the aiding stream's record format. The file needs nothing
// else from the testbench packages, so that any testbench package can include it.

// Line-of-sight truth at L1 that an aiding source samples, time in seconds
virtual class lgn_los_truth;
  virtual function real doppler_hz(real time_s);
    return 0.0;
  endfunction

  virtual function real rate_hz_s(real time_s);
    return 0.0;
  endfunction

  virtual function real jerk_m_s3(real time_s);
    return 0.0;
  endfunction
endclass

// Units of the record fields
class lgn_aid_units;
  static real sample_rate_hz = 48.0e6;
  static real l1_wavelength_m = 0.190293672798365;

  static function longint round_real(real x);
    return (x >= 0.0) ? longint'($floor(x + 0.5)) : -longint'($floor(-x + 0.5));
  endfunction

  // LSB 2^-48 cycles/sample, 40 bits signed
  static function longint freq_word(real hz);
    longint word;
    word = round_real(hz / sample_rate_hz * 281474976710656.0);
    if (word > 64'sd549755813887) word = 64'sd549755813887;
    if (word < -64'sd549755813888) word = -64'sd549755813888;
    return word;
  endfunction

  // LSB 2^-58 cycles/sample per sample, 32 bits signed
  static function int rate_word(real hz_s);
    longint word;
    word = round_real(hz_s / (sample_rate_hz * sample_rate_hz) * 288230376151711744.0);
    if (word > 64'sd2147483647) word = 64'sd2147483647;
    if (word < -64'sd2147483648) word = -64'sd2147483648;
    return int'(word);
  endfunction

  // Magnitude, LSB 2^-8 m/s^3, 16 bits
  static function int unsigned jerk_word(real m_s3);
    longint word;
    word = round_real(((m_s3 < 0.0) ? -m_s3 : m_s3) * 256.0);
    return (word > 65535) ? 65535 : int'(word);
  endfunction

  static function real freq_hz(longint word);
    return real'(word) / 281474976710656.0 * sample_rate_hz;
  endfunction

  static function real rate_hz_s(int word);
    return real'(word) / 288230376151711744.0 * sample_rate_hz * sample_rate_hz;
  endfunction

  // x * round(115/154 * 2^30), rounded, for the L5 carrier
  static function longint to_l5(longint x);
    logic signed [127:0] product;
    product = 128'(x) * 128'sd801820193 + (128'sd1 <<< 29);
    return longint'(product >>> 30);
  endfunction
endclass

// One aiding record; `extra_beats` and `reserved` make it malformed
class lgn_aid_record;
  int unsigned chan;
  bit on;
  longint freq;
  int rate;
  int unsigned jerk;
  bit [127:0] reserved;
  int unsigned extra_beats;
  real time_s;  // of the measurement

  function new(int unsigned chan = 0, bit on = 0);
    this.chan = chan;
    this.on = on;
    freq = 0;
    rate = 0;
    jerk = 0;
    reserved = '0;
    extra_beats = 0;
    time_s = 0.0;
  endfunction

  function bit malformed();
    return extra_beats != 0 || reserved != 0;
  endfunction

  function bit [127:0] beat();
    bit [127:0] data;
    data = '0;
    data[5:0] = 6'(chan);
    data[6] = on;
    data[47:8] = 40'(freq);
    data[79:48] = 32'(rate);
    data[95:80] = 16'(jerk);
    return data | (reserved & {32'hFFFF_FFFF, 88'd0, 8'h80});
  endfunction

  // Beats with their tlast, the last one closing the record
  function void beats(ref bit [127:0] data[$], ref bit last[$]);
    for (int unsigned k = 0; k <= extra_beats; k++) begin
      bit [127:0] word;
      word = beat();
      if (k > 0) word[5:0] = 6'(chan + k);
      data.push_back(word);
      last.push_back(k == extra_beats);
    end
  endfunction

  static function lgn_aid_record from_beat(bit [127:0] data);
    lgn_aid_record r;
    r = new(data[5:0], data[6]);
    r.freq = longint'($signed(data[47:8]));
    r.rate = int'($signed(data[79:48]));
    r.jerk = data[95:80];
    r.reserved = data & {32'hFFFF_FFFF, 88'd0, 8'h80};
    return r;
  endfunction

  function string describe();
    return $sformatf("chan %0d on %0b freq %0d (%0.2f Hz) rate %0d (%0.2f Hz/s) jerk %0d", chan,
                     on, freq, lgn_aid_units::freq_hz(freq), rate, lgn_aid_units::rate_hz_s(rate),
                     jerk);
  endfunction
endclass

// Inertial aiding of one channel: the truth sampled every `period_s`, each record
// delivered `latency_s` after its measurement, with white noise on Doppler and rate
class lgn_aid_source;
  lgn_los_truth truth;
  int unsigned chan;
  real period_s;
  real latency_s;
  real freq_sigma_hz;
  real rate_sigma_hz_s;
  real next_s;
  int unsigned made;

  // xorshift64, own state so that the source draws the same noise in every testbench
  longint unsigned state;
  bit have_spare;
  real spare;

  function new(lgn_los_truth truth, int unsigned chan, real period_s, real latency_s,
               longint unsigned seed = 1);
    this.truth = truth;
    this.chan = chan;
    this.period_s = period_s;
    this.latency_s = latency_s;
    freq_sigma_hz = 0.0;
    rate_sigma_hz_s = 0.0;
    next_s = 0.0;
    made = 0;
    state = (seed == 0) ? 64'd1 : seed;
    have_spare = 0;
  endfunction

  function real uniform();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return (real'(state >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function real gauss();
    real radius, angle;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle = 2.0 * 3.14159265358979323846 * uniform();
    spare = radius * $sin(angle);
    have_spare = 1;
    return radius * $cos(angle);
  endfunction

  // First measurement at `time_s`
  function void begin_at(real time_s);
    next_s = time_s;
  endfunction

  function lgn_aid_record measure(real time_s);
    lgn_aid_record r;
    real doppler, rate;
    doppler = truth.doppler_hz(time_s);
    rate = truth.rate_hz_s(time_s);
    if (freq_sigma_hz > 0.0) doppler += freq_sigma_hz * gauss();
    if (rate_sigma_hz_s > 0.0) rate += rate_sigma_hz_s * gauss();
    r = new(chan, 1);
    r.freq = lgn_aid_units::freq_word(doppler);
    r.rate = lgn_aid_units::rate_word(rate);
    r.jerk = lgn_aid_units::jerk_word(truth.jerk_m_s3(time_s));
    r.time_s = time_s;
    made++;
    return r;
  endfunction

  // The next record once its delivery time has come by `now_s`, else null
  function lgn_aid_record poll(real now_s);
    lgn_aid_record r;
    if (now_s < next_s + latency_s) return null;
    r = measure(next_s);
    next_s += period_s;
    return r;
  endfunction

  function lgn_aid_record off_record();
    lgn_aid_record r;
    r = new(chan, 0);
    return r;
  endfunction
endclass
