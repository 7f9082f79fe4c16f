// Line-of-sight trajectory, receiver oscillator and the binding of both bands to one satellite

// Closing distance along the line of sight with piecewise constant jerk, in metres and
// seconds, so that the L1 Doppler is the closing speed over the L1 wavelength
class lgn_trajectory extends lgn_los_truth;
  real seg_time[$];
  real seg_distance[$];
  real seg_speed[$];
  real seg_accel[$];
  real seg_jerk[$];

  function new(real speed, real accel = 0.0, real jerk = 0.0);
    seg_time.push_back(0.0);
    seg_distance.push_back(0.0);
    seg_speed.push_back(speed);
    seg_accel.push_back(accel);
    seg_jerk.push_back(jerk);
  endfunction

  static function lgn_trajectory from_doppler(real doppler_hz, real rate_hz_s = 0.0);
    lgn_trajectory t;
    t = new(doppler_hz * lgn_aid_units::l1_wavelength_m,
            rate_hz_s * lgn_aid_units::l1_wavelength_m);
    return t;
  endfunction

  // Segments are added in time order; the jerk holds from `time_s` on
  function void add_jerk(real time_s, real jerk);
    int s;
    s = seg_time.size() - 1;
    seg_distance.push_back(distance(time_s));
    seg_speed.push_back(speed(time_s));
    seg_accel.push_back(accel(time_s));
    seg_jerk.push_back(jerk);
    seg_time.push_back(time_s);
  endfunction

  // Acceleration step at `time_s` with the jerk going on as before
  function void add_accel(real time_s, real accel_step);
    add_jerk(time_s, seg_jerk[seg_jerk.size()-1]);
    seg_accel[seg_accel.size()-1] += accel_step;
  endfunction

  function int find(real time_s);
    for (int s = seg_time.size() - 1; s > 0; s--) if (time_s >= seg_time[s]) return s;
    return 0;
  endfunction

  function real distance(real time_s);
    int s;
    real dt;
    s  = find(time_s);
    dt = time_s - seg_time[s];
    return seg_distance[s] + seg_speed[s] * dt + seg_accel[s] * dt * dt / 2.0 +
        seg_jerk[s] * dt * dt * dt / 6.0;
  endfunction

  function real speed(real time_s);
    int s;
    real dt;
    s  = find(time_s);
    dt = time_s - seg_time[s];
    return seg_speed[s] + seg_accel[s] * dt + seg_jerk[s] * dt * dt / 2.0;
  endfunction

  function real accel(real time_s);
    int s;
    s = find(time_s);
    return seg_accel[s] + seg_jerk[s] * (time_s - seg_time[s]);
  endfunction

  // Doppler cycles at L1 from time zero
  function real l1_cycles(real time_s);
    return distance(time_s) / lgn_aid_units::l1_wavelength_m;
  endfunction

  virtual function real doppler_hz(real time_s);
    return speed(time_s) / lgn_aid_units::l1_wavelength_m;
  endfunction

  virtual function real rate_hz_s(real time_s);
    return accel(time_s) / lgn_aid_units::l1_wavelength_m;
  endfunction

  virtual function real jerk_m_s3(real time_s);
    return seg_jerk[find(time_s)];
  endfunction
endclass

// Receiver oscillator as the two-state clock model with white and random-walk frequency
// noise. The h-parameters of the low- and high-quality oscillators are those of
// "Generalized Carrier Tracking, Part II: Optimization and Implementation", section V.
class lgn_oscillator;
  real h0;
  real h_minus2;
  real bias_s;  // clock error
  real drift;  // fractional frequency error
  int unsigned stride;  // samples per step
  int unsigned count;
  lgn_rng rng;

  function new(real h0, real h_minus2, longint unsigned seed, int unsigned stride = 8);
    this.h0 = h0;
    this.h_minus2 = h_minus2;
    this.stride = stride;
    bias_s = 0.0;
    drift = 0.0;
    count = 0;
    rng = new(seed);
  endfunction

  static function lgn_oscillator low_quality(longint unsigned seed);
    lgn_oscillator o;
    o = new(1.0e-21, 2.0e-20, seed);
    return o;
  endfunction

  static function lgn_oscillator high_quality(longint unsigned seed);
    lgn_oscillator o;
    o = new(6.4e-20, 4.3e-23, seed);
    return o;
  endfunction

  // One sample; the noise is drawn once per stride and the drift held in between
  function void advance();
    real tau, white, walk, var_bias, var_drift, covariance, drift_step;
    count++;
    if (count < stride) begin
      bias_s += drift / LgnSampleRate;
      return;
    end
    count = 0;
    tau = real'(stride) / LgnSampleRate;
    white = h0 / 2.0;
    walk = 2.0 * LgnPi * LgnPi * h_minus2;
    var_bias = white * tau + walk * tau * tau * tau / 3.0;
    var_drift = walk * tau;
    covariance = walk * tau * tau / 2.0;
    drift_step = (var_drift > 0.0) ? $sqrt(var_drift) * rng.gauss() : 0.0;
    bias_s += drift / LgnSampleRate;
    if (var_drift > 0.0)
      bias_s += covariance / var_drift * drift_step +
          $sqrt(var_bias - covariance * covariance / var_drift) * rng.gauss();
    else bias_s += $sqrt(var_bias) * rng.gauss();
    drift += drift_step;
  endfunction
endclass
