// Real-arithmetic model of one notch filter and of the cascaded pair

class notch_filter_model;
  bit enable;
  int pole, step, avg;
  real thresh;

  real z_re, z_im, s_re, s_im, ar_power, tone_power;
  bit lock;
  real tone_re, tone_im;

  function new();
    pole = 6;
    step = 6;
    avg = 8;
    thresh = 1024.0;
    enable = 0;
    clear();
  endfunction

  function void clear();
    z_re = 0.0;
    z_im = 0.0;
    s_re = 0.0;
    s_im = 0.0;
    ar_power = 0.0;
    tone_power = 0.0;
    lock = 0;
    tone_re = 0.0;
    tone_im = 0.0;
  endfunction

  static function real clamp(real value, real low, real high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Frequency of the zero in cycles per sample
  function real freq();
    if (z_re == 0.0 && z_im == 0.0) return 0.0;
    return $atan2(z_im, z_re) / (2.0 * LgnPi);
  endfunction

  // One sample; returns the notch output and leaves the tone estimate in tone_re/im
  function void step_sample(real x_re, real x_im, output real y_re, output real y_im);
    real p_re, p_im, a_re, a_im, g_re, g_im, c_re, c_im, scale, e;
    if (!enable) begin
      clear();
      y_re = x_re;
      y_im = x_im;
      return;
    end
    p_re = z_re * s_re - z_im * s_im;
    p_im = z_re * s_im + z_im * s_re;
    tone_re = clamp(p_re / real'(2 ** pole), -1024.0, 1023.0);
    tone_im = clamp(p_im / real'(2 ** pole), -1024.0, 1023.0);
    a_re = clamp(x_re + p_re - tone_re, -524288.0, 524287.0);
    a_im = clamp(x_im + p_im - tone_im, -524288.0, 524287.0);
    y_re = clamp(x_re - tone_re, -512.0, 511.0);
    y_im = clamp(x_im - tone_im, -512.0, 511.0);
    ar_power += (s_re * s_re + s_im * s_im - ar_power) / real'(2 ** avg);
    e = (ar_power >= 1.0) ? $floor($ln(ar_power) / $ln(2.0)) : 0.0;
    g_re = y_re * s_re + y_im * s_im;
    g_im = y_im * s_re - y_re * s_im;
    scale = $pow(2.0, -(real'(step) + e));
    c_re = clamp(z_re + clamp(g_re * scale, -4.0, 4.0), -2.0, 2.0);
    c_im = clamp(z_im + clamp(g_im * scale, -4.0, 4.0), -2.0, 2.0);
    if (c_re * c_re + c_im * c_im <= 1.0) begin
      z_re = c_re;
      z_im = c_im;
    end
    s_re = a_re;
    s_im = a_im;
    tone_power += (tone_re * tone_re + tone_im * tone_im - tone_power) / real'(2 ** avg);
    if (!lock && tone_power >= thresh) lock = 1;
    else if (lock && tone_power < $floor(thresh / 2.0)) lock = 0;
  endfunction
endclass

class notch_pair_model;
  notch_filter_model filter[2];
  int events[2];

  function new();
    foreach (filter[k]) filter[k] = new();
    events = '{0, 0};
  endfunction

  // A sample that the pair takes; returns the output of the pair
  function void take(real x_re, real x_im, output real out_re, output real out_im);
    bit lock_before[2];
    real y_re[2], y_im[2];
    foreach (filter[k]) lock_before[k] = filter[k].lock;
    filter[0].step_sample(x_re, x_im, y_re[0], y_im[0]);
    filter[1].step_sample(y_re[0], y_im[0], y_re[1], y_im[1]);
    out_re = x_re;
    out_im = x_im;
    foreach (filter[k]) begin
      if (lock_before[k]) begin
        out_re -= filter[k].tone_re;
        out_im -= filter[k].tone_im;
      end
      if (filter[k].lock != lock_before[k]) events[k]++;
    end
    out_re = notch_filter_model::clamp(out_re, -512.0, 511.0);
    out_im = notch_filter_model::clamp(out_im, -512.0, 511.0);
  endfunction
endclass
