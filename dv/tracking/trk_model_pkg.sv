// Reference model of the tracking discriminators and loop engine
package trk_model_pkg;

  import lgn_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam int UpdateDelay = 80;

  typedef logic signed [127:0] wide_t;

  // Discriminators, real arithmetic

  function automatic real clamp(real value, real low, real high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic real angle_cycles(real y, real x);
    if (x == 0.0 && y == 0.0) return 0.0;
    return $atan2(y, x) / (2.0 * Pi);
  endfunction

  // Two-quadrant phase error in cycles, reflected through the origin for ip < 0
  function automatic real phase_cycles(real ip, real qp);
    real s = (ip < 0.0) ? -1.0 : 1.0;
    return angle_cycles(s * qp, s * ip);
  endfunction

  // Phase error before rounding, in LSB of 2^-16 cycle
  function automatic real discrim_phase(longint ip, longint qp);
    return clamp(65536.0 * phase_cycles(real'(ip), real'(qp)), -16384.0, 16383.0);
  endfunction

  // Frequency error before rounding, in LSB of 2^-16 cycle
  function automatic real discrim_freq(longint cross_sum, longint dot_sum);
    if (cross_sum == 0 && dot_sum == 0) return 0.0;
    if (cross_sum == 0 && dot_sum < 0) return 32767.0;
    return clamp(65536.0 * angle_cycles(real'(cross_sum), real'(dot_sum)), -32768.0, 32767.0);
  endfunction

  function automatic real discrim_mag(longint x, longint y);
    return $sqrt(real'(x) * real'(x) + real'(y) * real'(y));
  endfunction

  // Code error from the reported magnitudes, exact in integers
  function automatic int discrim_code(longint unsigned mag_e, longint unsigned mag_l);
    longint unsigned den = mag_e + mag_l;
    longint unsigned diff;
    longint unsigned quotient;
    bit negative;
    if (den == 0) return 0;
    negative = mag_l > mag_e;
    diff = negative ? mag_l - mag_e : mag_e - mag_l;
    quotient = ((diff << 16) + den) / (den << 1);
    if (!negative && quotient > 32767) return 32767;
    if (negative && quotient > 32768) return -32768;
    return negative ? -int'(quotient) : int'(quotient);
  endfunction

  // Integers within one LSB of a real value, nearest first
  function automatic void near_integers(real value, int low, int high, ref int values[$]);
    int nearest = $rtoi((value >= 0.0) ? value + 0.5 : value - 0.5);
    values.delete();
    for (int k = 0; k <= 2; k++) begin
      int candidates[2];
      candidates[0] = nearest + k;
      candidates[1] = nearest - k;
      for (int s = 0; s < ((k == 0) ? 1 : 2); s++) begin
        real gap = real'(candidates[s]) - value;
        if (gap < 0.0) gap = -gap;
        if (gap <= 1.0 && candidates[s] >= low && candidates[s] <= high)
          values.push_back(candidates[s]);
      end
    end
    if (values.size() == 0) values.push_back((nearest < low) ? low : (nearest > high) ? high : nearest);
  endfunction

  // Fixed-point arithmetic

  function automatic wide_t sat(wide_t value, int bits);
    wide_t high = (wide_t'(1) <<< (bits - 1)) - 1;
    wide_t low = -(wide_t'(1) <<< (bits - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic int bit_length(wide_t value);
    int n = 0;
    while (value > 0) begin
      value = value >>> 1;
      n++;
    end
    return n;
  endfunction

  function automatic int clog2(int value);
    int k = 0;
    while ((1 << k) < value) k++;
    return k;
  endfunction

  typedef struct {
    int mantissa;
    int exponent;
  } gain_t;

  function automatic gain_t gain_from_real(real value);
    gain_t g;
    real scaled;
    int x;
    if (value <= 0.0) begin
      g.mantissa = 0;
      g.exponent = 0;
      return g;
    end
    begin
      real l2 = -$ln(value) / $ln(2.0);
      int c = $rtoi(l2);
      if (real'(c) < l2) c++;
      x = (c - 1 > 0) ? c - 1 : 0;
    end
    if (x > 63) x = 63;
    scaled = value * (2.0 ** (16 + x));
    g.mantissa = (scaled > 65535.0) ? 65535 : $rtoi(scaled + 0.5);
    g.exponent = x;
    return g;
  endfunction

  function automatic logic [31:0] gain_word(gain_t g);
    return {10'd0, 6'(g.exponent), 16'(g.mantissa)};
  endfunction

  function automatic real gain_value(gain_t g);
    return real'(g.mantissa) * (2.0 ** (-(16 + g.exponent)));
  endfunction

  // tau(v, G, Qd) = floor(v m 2^(Qd - x))
  function automatic wide_t tau(int v, gain_t g, int qd);
    wide_t product = wide_t'(v) * wide_t'(g.mantissa);
    int shift = qd - g.exponent;
    if (shift >= 0) return product <<< shift;
    return product >>> (-shift);
  endfunction

  // One gain set as programmed
  typedef struct {
    int t;
    int mode;
    int pll_states;
    int fll_states;
    bit enable;
    gain_t gc;
    gain_t gf;
    gain_t gr;
    gain_t hf;
    gain_t hr;
    gain_t dp;
    gain_t di;
    int gen;
    bit align_ok;
  } gain_set_t;

  function automatic logic [31:0] gain_cfg_word(gain_set_t set);
    return {7'd0, set.enable, 6'd0, 2'(set.fll_states), 2'd0, 2'(set.pll_states), 2'd0,
            2'(set.mode), 8'(set.t)};
  endfunction

  function automatic gain_set_t open_loop_set();
    gain_set_t set;
    gain_t zero = '{0, 0};
    set.t = 1;
    set.mode = 0;
    set.pll_states = 1;
    set.fll_states = 0;
    set.enable = 0;
    set.gc = zero;
    set.gf = zero;
    set.gr = zero;
    set.hf = zero;
    set.hr = zero;
    set.dp = zero;
    set.di = zero;
    set.gen = 0;
    set.align_ok = 1;
    return set;
  endfunction

  // Gains from loop bandwidths, the standard continuous-loop formulas
  localparam real SamplePeriod = 1.0 / 48.0e6;

  typedef struct {
    int t;
    int mode;
    int pll_states;
    int fll_states;
    real pll_bn;
    real fll_bw;
    real dll_bn;
    int dll_states;
    real interval_s;
    real fll_spacing_s;
    real code_slope;
    real pll_goal;
    real fll_goal;
    real dll_goal;
  } loop_design_t;

  // Loop gains as real numbers, in the units of the gain registers
  typedef struct {
    real gc, gf, gr, hf, hr, dp, di;
  } gain_values_t;

  // Gain design and the closed-loop noise bandwidth of the linearized loops. These are
  // static class methods so that Verilator does not inline them at every call.
  class trk_gain_design;
    static function automatic gain_values_t design_values(loop_design_t d);
      gain_values_t g = '{default: 0.0};
      real w0, wf, wd;
      real ts = SamplePeriod;
      real ti = d.interval_s;
      case (d.pll_states)
        3: begin
          w0 = d.pll_bn / 0.7845;
          g.gc = 2.4 * w0 * ts;
          g.gf = 1.1 * w0 * w0 * ti * ts;
          g.gr = w0 * w0 * w0 * ti * ts * ts;
        end
        2: begin
          w0 = d.pll_bn / 0.53;
          g.gc = 1.414 * w0 * ts;
          g.gf = w0 * w0 * ti * ts;
        end
        default: begin
          w0 = 4.0 * d.pll_bn;
          g.gc = w0 * ts;
        end
      endcase
      if (d.pll_bn == 0.0) begin
        g.gc = 0.0;
        g.gf = 0.0;
        g.gr = 0.0;
      end
      case (d.fll_states)
        2: begin
          wf = d.fll_bw / 0.53;
          g.hf = 1.414 * wf * ti * ts / d.fll_spacing_s;
          g.hr = wf * wf * ti * ts * ts / d.fll_spacing_s;
        end
        1: begin
          wf = 4.0 * d.fll_bw;
          g.hf = wf * ti * ts / d.fll_spacing_s;
        end
        default: ;
      endcase
      if (d.dll_states == 2) begin
        wd = d.dll_bn / 0.53;
        g.dp = 2.828 * wd * d.code_slope * ts;
        g.di = 2.0 * wd * wd * ti * d.code_slope * ts;
      end else if (d.dll_states == 1) begin
        wd = 4.0 * d.dll_bn;
        g.dp = 2.0 * wd * d.code_slope * ts;
      end
      return g;
    endfunction

    static function automatic gain_set_t design_gains(loop_design_t d);
      gain_set_t set = open_loop_set();
      gain_values_t g = design_values(d);
      set.t = d.t;
      set.mode = d.mode;
      set.pll_states = d.pll_states;
      set.fll_states = d.fll_states;
      set.enable = 1;
      set.gc = gain_from_real(g.gc);
      set.gf = gain_from_real(g.gf);
      set.gr = gain_from_real(g.gr);
      set.hf = gain_from_real(g.hf);
      set.hr = gain_from_real(g.hr);
      set.dp = gain_from_real(g.dp);
      set.di = gain_from_real(g.di);
      return set;
    endfunction

  
    // Sum of psi0 + i f0 + rate i (i - 1) / 2 over i0 <= i < i1
    static function automatic real piece_sum(real psi0, real f0, real rate, real i0, real i1);
      real p1 = i1 * (i1 - 1.0) / 2.0 - i0 * (i0 - 1.0) / 2.0;
      real p2 = i1 * (i1 - 1.0) * (i1 - 2.0) / 6.0 - i0 * (i0 - 1.0) * (i0 - 2.0) / 6.0;
      return (i1 - i0) * psi0 + f0 * p1 + rate * p2;
    endfunction

    // Mean NCO phase over [first, stop) of an interval whose words change at the apply sample
    static function automatic real interval_mean(real psi, real f_old, real r_old, bit change,
                                          real f_new, real r_new, real first, real stop);
      real apply = real'(UpdateDelay - 1);
      real total = 0.0;
      real psi_apply = psi + apply * f_old + r_old * apply * (apply - 1.0) / 2.0;
      if (!change) return piece_sum(psi, f_old, r_old, first, stop) / (stop - first);
      if (first < apply) total += piece_sum(psi, f_old, r_old, first, (stop < apply) ? stop : apply);
      if (stop > apply) begin
        real a = (first > apply) ? first : apply;
        total += piece_sum(psi_apply, f_new, r_new, a - apply, stop - apply);
      end
      return total / (stop - first);
    endfunction

    // loop: 0 PLL alone, 1 FLL alone, 2 DLL; returns 0 when unstable or unsettled
    static function automatic real loop_bandwidth(gain_set_t set, loop_design_t d, int loop);
      real samples = real'($rtoi(d.interval_s / SamplePeriod + 0.5));
      real segment = (d.fll_spacing_s > 0.0) ? real'($rtoi(2.0 * d.fll_spacing_s / SamplePeriod + 0.5)) : samples;
      int segments = $rtoi(samples / segment);
      real gc = gain_value(set.gc), gf = gain_value(set.gf), gr = gain_value(set.gr);
      real hf = gain_value(set.hf), hr = gain_value(set.hr);
      real dp = gain_value(set.dp) / 2.0 / d.code_slope, di = gain_value(set.di) / 2.0 / d.code_slope;
      real target = (loop == 0) ? d.pll_bn : (loop == 1) ? d.fll_bw : d.dll_bn;
      int intervals = $rtoi(200.0 / (target * d.interval_s));
      real f = 0.0, r = 0.0, p = 0.0, rate_word = 0.0, w = 0.0;
      real psi = 0.0, nco_f = 0.0, nco_r = 0.0, new_f = 0.0, new_r = 0.0;
      bit change = 0;
      real sum = 0.0, sum_sq = 0.0, peak = 0.0, tail = 0.0;
      int states = (set.pll_states == 0) ? 1 : set.pll_states;
      if (segments < 1) segments = 1;
      if (intervals < 4000) intervals = 4000;
      if (intervals > 400000) intervals = 400000;
      if (loop == 0) begin
        hf = 0.0;
        hr = 0.0;
      end else if (loop == 1) begin
        gc = 0.0;
        gf = 0.0;
        gr = 0.0;
      end
      for (int k = 0; k < intervals; k++) begin
        real noise = (k == 0) ? 1.0 : 0.0;
        real out, theta, nu, psi_end, f_end, apply, a, f_minus, delta, eps, err;
        apply = real'(UpdateDelay - 1);
        if (change) begin
          real psi_apply = psi + apply * nco_f + nco_r * apply * (apply - 1.0) / 2.0;
          psi_end = psi_apply + (samples - apply) * new_f + new_r * (samples - apply) * (samples - apply - 1.0) / 2.0;
          f_end = new_f + (samples - apply) * new_r;
        end else begin
          psi_end = psi + samples * nco_f + nco_r * samples * (samples - 1.0) / 2.0;
          f_end = nco_f + samples * nco_r;
        end
        a = interval_mean(psi, nco_f, nco_r, change, new_f, new_r, 0.0, samples);
        theta = 0.0;
        nu = 0.0;
        if (loop == 0) begin
          theta = -a + noise;
          out = a;
        end else if (loop == 1) begin
          for (int g = 0; g < segments; g++) begin
            real first = real'(g) * segment;
            real half = real'($rtoi(segment) / 2);
            real e1 = -interval_mean(psi, nco_f, nco_r, change, new_f, new_r, first, first + half);
            real e2 = -interval_mean(psi, nco_f, nco_r, change, new_f, new_r, first + half, first + segment);
            nu += (e2 - e1) / real'(segments);
          end
          nu += noise * d.fll_spacing_s / SamplePeriod;
          out = (psi_end - psi) / samples / SamplePeriod;
        end else begin
          out = a;
          err = -a + noise;
        end
        if (change) nco_r = new_r;
        psi = psi_end;
        nco_f = f_end;

        if (loop == 2) begin
          w = w + di * err;
          new_f = w + dp * err;
          new_r = 0.0;
        end else begin
          f_minus = f + rate_word * samples;
          delta = ((states >= 2) ? gf * theta : 0.0) + ((set.fll_states >= 1) ? hf * nu : 0.0);
          f = f_minus + delta;
          r = r + ((states >= 3) ? gr * theta : 0.0) + ((set.fll_states >= 2) ? hr * nu : 0.0);
          eps = theta + real'(UpdateDelay) * (delta - p);
          p = (set.mode == 1) ? gc * eps : 0.0;
          rate_word = r;
          new_f = f + p;
          new_r = r;
        end
        change = 1;

        sum += out;
        sum_sq += out * out;
        if (out > peak) peak = out;
        if (-out > peak) peak = -out;
        if (k >= intervals - intervals / 10) tail = (out > tail) ? out : (-out > tail) ? -out : tail;
        if (peak > 1.0e12) return 0.0;
      end
      if (sum < 1.0e-9 && sum > -1.0e-9) return 0.0;
      if (tail > 1.0e-4 * peak) return 0.0;
      return sum_sq / (sum * sum) / (2.0 * d.interval_s);
    endfunction

    // Standard gains with the design bandwidths scaled until each discrete loop is on target.
    // Near BN T = 0.36 the bandwidth rises so steeply with the design value that each step
    // overshoots, so the scaling goes on past six steps while a loop is 0.5% off its aim.
    static function automatic loop_design_t correct_design(loop_design_t d, real aim);
      loop_design_t plan = d;
      for (int loop = 0; loop < 3; loop++) begin
        real target = (loop == 0) ? d.pll_bn : (loop == 1) ? d.fll_bw : d.dll_bn;
        bit active = (loop == 0) ? (d.mode == 1 && d.pll_bn > 0.0)
                   : (loop == 1) ? (d.fll_states > 0 && d.fll_bw > 0.0) : (d.dll_states > 0 && d.dll_bn > 0.0);
        if (!active) continue;
        for (int step = 0; step < 60; step++) begin
          real measured = loop_bandwidth(design_gains(plan), plan, loop);
          real scale;
          if (measured <= 0.0) break;
          scale = target * aim / measured;
          if (step >= 6 && scale > 1.0 / 1.005 && scale < 1.005) break;
          if (loop == 0) plan.pll_bn *= scale;
          else if (loop == 1) plan.fll_bw *= scale;
          else plan.dll_bn *= scale;
        end
      end
      return plan;
    endfunction
  endclass

  // Discriminator inputs of one closed interval
  typedef struct {
    longint ip, qp, cross_sum, dot_sum, ei, eq, li, lq;
  } discrim_sums_t;

  // Predicted update with its context
  typedef struct {
    bit valid;
    int chan;
    int gen;
    longint apply_index;
    bit aid_on;
    discrim_sums_t sums;
    gain_set_t set;
    int interval_epochs;
    int first_epoch;
    int last_epoch;
    real phase_real;
    real freq_real;
  } prediction_t;

  // Loop context of one channel
  class trk_loop_chan;
    int chan;
    bit running;
    int gen;

    // TRACK_CFG
    bit pilot;
    int mode_cfg;
    bit bit_sync;
    int bit_period;
    int bit_phase;
    int sec_len;

    gain_set_t active;
    bit pending_valid;
    gain_set_t pending;

    // Sum part
    longint expect_epoch;
    bit waiting_period_end;
    int count;
    int interval_first;
    wide_t s_p[2], s_e[2], s_l[2];
    wide_t b_p[2], b_e[2], b_l[2];
    wide_t h1[2];
    wide_t x_sum, d_sum;
    bit last_sec_sync;

    // Estimator row
    wide_t f, r, p, w;
    longint rate_word;
    longint n0;
    bit aid;
    longint aid_freq_last;
    longint aid_rate_last;

    // Events seen by the model
    int takes;
    int drops;
    int drop_gen, drop_mode, drop_t;
    int mode_changes;
    int stale_dumps;
    int events;

    function new(int chan);
      this.chan = chan;
      running = 0;
      gen = 0;
      pilot = 0;
      mode_cfg = 0;
      bit_sync = 0;
      bit_period = 1;
      bit_phase = 0;
      sec_len = 0;
      active = open_loop_set();
      pending_valid = 0;
      takes = 0;
      drops = 0;
      drop_gen = 0;
      drop_mode = 0;
      drop_t = 0;
      mode_changes = 0;
      stale_dumps = 0;
      events = 0;
    endfunction

    function int period_now();
      if (pilot) return (sec_len >= 2) ? sec_len : 1;
      return (bit_period == 0) ? 1 : bit_period;
    endfunction

    function void clear_sums();
      for (int k = 0; k < 2; k++) begin
        s_p[k] = 0; s_e[k] = 0; s_l[k] = 0;
        b_p[k] = 0; b_e[k] = 0; b_l[k] = 0;
        h1[k] = 0;
      end
      x_sum = 0;
      d_sum = 0;
      count = 0;
    endfunction

    // GAIN_LOAD, with the alignment check at the write
    function void load(gain_set_t set);
      int period = period_now();
      set.align_ok = (set.t % period == 0) || (period % set.t == 0);
      pending = set;
      pending_valid = 1;
    endfunction

    function void start(chan_cmd_t cmd);
      gen = int'(cmd.gen);
      running = 1;
      clear_sums();
      expect_epoch = 0;
      waiting_period_end = 0;
      interval_first = 0;
      last_sec_sync = 0;
      f = wide_t'(cmd.carr_freq) <<< 16;
      r = wide_t'(cmd.carr_rate) <<< 16;
      p = 0;
      rate_word = longint'(cmd.carr_rate);
      w = wide_t'({1'b0, cmd.code_freq}) <<< 16;
      n0 = longint'(cmd.start_index) - UpdateDelay;
      aid = 0;
      aid_freq_last = 0;
      aid_rate_last = 0;
      if (pending_valid && pending.t == 1 && pending.gen == gen && pending.mode == mode_cfg) begin
        if (pending.mode != active.mode) mode_changes++;
        active = pending;
        takes++;
        events |= 1;
      end else begin
        if (pending_valid) begin
          drops++;
          if (pending.gen != gen) begin
            drop_gen++;
            events |= 2;
          end else if (pending.mode != mode_cfg) begin
            drop_mode++;
            events |= 4;
          end else begin
            drop_t++;
            events |= 8;
          end
        end
        if (active.mode != 0) mode_changes++;
        active = open_loop_set();
      end
      pending_valid = 0;
    endfunction

    function void stop(chan_cmd_t cmd);
      gen = int'(cmd.gen);
      running = 0;
    endfunction

    // Take or drop the pending set at a boundary
    function void boundary(bit in_sync);
      if (!pending_valid) return;
      if (pending.gen != gen) begin
        drops++;
        drop_gen++;
        events |= 2;
      end else if (pending.mode != mode_cfg) begin
        drops++;
        drop_mode++;
        events |= 4;
      end else if (!(in_sync || pending.t == 1) || !pending.align_ok) begin
        drops++;
        drop_t++;
        events |= 8;
      end else begin
        if (pending.mode != active.mode) mode_changes++;
        active = pending;
        takes++;
        events |= 1;
      end
      pending_valid = 0;
    endfunction

    // Sum part for one dump; returns 1 when an interval closes
    function bit take_dump(epoch_dump_t dump, output prediction_t pred);
      logic signed [AccW-1:0] tap_p[2], tap_e[2], tap_l[2], tap_h[2];
      bit sec_bit, in_sync, wipe, last_of_period, closes, segment_end;
      int period, eff_period, q, seg_len, j, shift;
      longint epoch_number;
      wide_t wiped_p[2], wiped_e[2], wiped_l[2], wiped_h[2];
      wide_t a1[2], a2[2], total[2];
      gain_set_t used;

      pred = '{default: 0};
      pred.valid = 0;

      if (dump.partial) return 0;
      if (!running || int'(dump.gen) != gen) begin
        stale_dumps++;
        return 0;
      end

      // Epoch number and lost epochs
      epoch_number = expect_epoch + longint'(16'(dump.epoch - 16'(expect_epoch)));
      if (epoch_number != expect_epoch) begin
        clear_sums();
        waiting_period_end = 1;
      end
      expect_epoch = epoch_number + 1;

      // Tracked component
      if (pilot) begin
        tap_p[0] = dump.acc[TapPilotP].i; tap_p[1] = dump.acc[TapPilotP].q;
        tap_e[0] = dump.acc[TapPilotE].i; tap_e[1] = dump.acc[TapPilotE].q;
        tap_l[0] = dump.acc[TapPilotL].i; tap_l[1] = dump.acc[TapPilotL].q;
        tap_h[0] = dump.acc[TapPilotHalf].i; tap_h[1] = dump.acc[TapPilotHalf].q;
        sec_bit = dump.pilot.sec_chip;
        period = (sec_len >= 2) ? sec_len : 1;
        q = int'(dump.pilot.sec_index);
        in_sync = (sec_len < 2) || dump.pilot.sec_sync;
        last_sec_sync = dump.pilot.sec_sync;
      end else begin
        int pb = (bit_period == 0) ? 1 : bit_period;
        int c = int'(epoch_number % longint'(pb));
        tap_p[0] = dump.acc[TapDataP].i; tap_p[1] = dump.acc[TapDataP].q;
        tap_e[0] = dump.acc[TapDataE].i; tap_e[1] = dump.acc[TapDataE].q;
        tap_l[0] = dump.acc[TapDataL].i; tap_l[1] = dump.acc[TapDataL].q;
        tap_h[0] = dump.acc[TapDataHalf].i; tap_h[1] = dump.acc[TapDataHalf].q;
        sec_bit = dump.data.sec_chip;
        period = pb;
        q = (c - bit_phase % pb + pb) % pb;
        in_sync = bit_sync;
        last_sec_sync = dump.data.sec_sync;
      end
      eff_period = in_sync ? period : 1;
      last_of_period = (eff_period == 1) || (q == eff_period - 1);

      // Waiting for a period end after a lost epoch
      if (waiting_period_end) begin
        if (last_of_period) begin
          waiting_period_end = 0;
          boundary(in_sync);
          interval_first = int'(epoch_number) + 1;
        end
        return 0;
      end

      for (int k = 0; k < 2; k++) begin
        wiped_p[k] = sec_bit ? -wide_t'(tap_p[k]) : wide_t'(tap_p[k]);
        wiped_e[k] = sec_bit ? -wide_t'(tap_e[k]) : wide_t'(tap_e[k]);
        wiped_l[k] = sec_bit ? -wide_t'(tap_l[k]) : wide_t'(tap_l[k]);
        wiped_h[k] = sec_bit ? -wide_t'(tap_h[k]) : wide_t'(tap_h[k]);
      end

      wipe = !pilot && bit_sync && active.t > period;
      if (count == 0) interval_first = int'(epoch_number);

      // Sums and the FLL halves
      if (wipe) begin
        seg_len = period;
        j = q;
        for (int k = 0; k < 2; k++) begin
          b_p[k] = sat(b_p[k] + wiped_p[k], 32);
          b_e[k] = sat(b_e[k] + wiped_e[k], 32);
          b_l[k] = sat(b_l[k] + wiped_l[k], 32);
        end
      end else begin
        seg_len = active.t;
        j = count;
        for (int k = 0; k < 2; k++) begin
          s_p[k] = sat(s_p[k] + wiped_p[k], 32);
          s_e[k] = sat(s_e[k] + wiped_e[k], 32);
          s_l[k] = sat(s_l[k] + wiped_l[k], 32);
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (j < seg_len / 2) h1[k] = sat(h1[k] + wiped_p[k], 32);
        else if ((seg_len % 2 == 1) && j == seg_len / 2) h1[k] = sat(h1[k] + wiped_h[k], 32);
      end
      segment_end = (j == seg_len - 1);
      if (segment_end) begin
        shift = 6 + clog2(seg_len);
        for (int k = 0; k < 2; k++) begin
          total[k] = wipe ? b_p[k] : s_p[k];
          a1[k] = sat((h1[k] + (wide_t'(1) <<< (shift - 1))) >>> shift, 18);
          a2[k] = sat((total[k] - h1[k] + (wide_t'(1) <<< (shift - 1))) >>> shift, 18);
          h1[k] = 0;
        end
        x_sum = x_sum + (a1[0] * a2[1] - a1[1] * a2[0]);
        d_sum = d_sum + (a1[0] * a2[0] + a1[1] * a2[1]);
      end
      if (wipe && q == period - 1) begin
        bit negative = b_p[0] < 0;
        for (int k = 0; k < 2; k++) begin
          s_p[k] = sat(s_p[k] + (negative ? -b_p[k] : b_p[k]), 32);
          s_e[k] = sat(s_e[k] + (negative ? -b_e[k] : b_e[k]), 32);
          s_l[k] = sat(s_l[k] + (negative ? -b_l[k] : b_l[k]), 32);
          b_p[k] = 0; b_e[k] = 0; b_l[k] = 0;
        end
      end

      // Interval close
      count++;
      closes = (count == active.t);
      if (!closes) return 0;

      pred.valid = 1;
      pred.chan = chan;
      pred.gen = gen;
      pred.apply_index = longint'(dump.index) + UpdateDelay;
      pred.aid_on = dump.aid_on;
      pred.sums.ip = longint'(s_p[0]);
      pred.sums.qp = longint'(s_p[1]);
      pred.sums.ei = longint'(s_e[0]);
      pred.sums.eq = longint'(s_e[1]);
      pred.sums.li = longint'(s_l[0]);
      pred.sums.lq = longint'(s_l[1]);
      begin
        int k = bit_length((x_sum < 0) ? -x_sum : x_sum);
        int kd = bit_length((d_sum < 0) ? -d_sum : d_sum);
        if (kd > k) k = kd;
        k = (k > 30) ? k - 30 : 0;
        pred.sums.cross_sum = (k > 0) ? longint'((x_sum + (wide_t'(1) <<< (k - 1))) >>> k) : longint'(x_sum);
        pred.sums.dot_sum = (k > 0) ? longint'((d_sum + (wide_t'(1) <<< (k - 1))) >>> k) : longint'(d_sum);
      end
      pred.interval_epochs = active.t;
      pred.first_epoch = interval_first;
      pred.last_epoch = int'(epoch_number);
      pred.set = active;
      pred.phase_real = discrim_phase(pred.sums.ip, pred.sums.qp);
      pred.freq_real = discrim_freq(pred.sums.cross_sum, pred.sums.dot_sum);
      clear_sums();

      used = active;
      if (last_of_period) boundary(in_sync);
      pred.set = used;
      return 1;
    endfunction

    // Estimator words for given discriminator outputs; commits when asked
    function void estimate(prediction_t pred, longint n_e, bit aid_on, longint aid_freq,
                           longint aid_rate, int theta, int nu, int delta, bit commit,
                           output longint carr_freq, output longint carr_rate,
                           output longint code_freq);
      gain_set_t set = pred.set;
      longint samples;
      wide_t f_minus, f_plus, r_plus, w_plus, p_plus, delta_f, term_tf, term_tr, term_uf;
      wide_t term_ur, term_dp, term_di, eps, word;
      wide_t f_now, r_now;
      longint rate_run, rate_now;
      int theta_used;
      int states;
      longint elapsed = n_e - n0;

      samples = longint'(32'(elapsed));
      if (samples > 64'd16777215) samples = 16777215;

      // Rebase on a change of the aiding state. On an enable the dump's term already holds the
      // aiding rate integrated up to n_e, so the interval runs at the old R. A dump after a
      // disable carries zero terms, so the move back takes those of the previous interval's last
      // dump and runs the interval at the rebased R, which integrates the rest.
      f_now = f;
      r_now = r;
      rate_run = rate_word;
      rate_now = rate_word;
      if (aid_on && !aid) begin
        f_now = f_now - (wide_t'(aid_freq) <<< 16);
        r_now = r_now - (wide_t'(aid_rate) <<< 16);
        rate_now = longint'($signed(32'(rate_word - aid_rate)));
      end else if (!aid_on && aid) begin
        f_now = f_now + (wide_t'(aid_freq_last) <<< 16);
        r_now = r_now + (wide_t'(aid_rate_last) <<< 16);
        rate_run = longint'($signed(32'(rate_word + aid_rate_last)));
        rate_now = rate_run;
      end
      f_minus = sat(f_now + ((wide_t'(rate_run) * wide_t'(samples)) <<< 6), 64);

      if (!set.enable) begin
        if (commit) begin
          f = f_minus;
          r = r_now;
          rate_word = rate_now;
          n0 = n_e;
          aid = aid_on;
          aid_freq_last = aid_freq;
          aid_rate_last = aid_rate;
        end
        carr_freq = 0;
        carr_rate = 0;
        code_freq = 0;
        return;
      end

      theta_used = (set.mode == 0) ? 0 : theta;
      states = (set.pll_states == 0) ? 1 : set.pll_states;
      term_tf = (states >= 2) ? tau(theta_used, set.gf, 32) : 0;
      term_tr = (states >= 3) ? tau(theta_used, set.gr, 42) : 0;
      term_uf = (set.fll_states >= 1) ? tau(nu, set.hf, 32) : 0;
      term_ur = (set.fll_states >= 2) ? tau(nu, set.hr, 42) : 0;
      term_dp = tau(delta, set.dp, 32);
      term_di = tau(delta, set.di, 32);

      delta_f = term_tf + term_uf;
      f_plus = sat(f_minus + delta_f, 64);
      r_plus = sat(r_now + term_tr + term_ur, 48);
      w_plus = sat(w + term_di, 64);
      eps = sat(wide_t'(theta_used) + ((wide_t'(UpdateDelay) * (delta_f - p)) >>> 48), 16);
      p_plus = (set.mode == 1) ? sat(tau(int'(eps), set.gc, 32), 48) : 0;

      carr_freq = longint'(sat((f_plus + p_plus) >>> 16, 48));
      carr_rate = longint'(sat(r_plus >>> 16, 32));
      word = (w_plus + term_dp) >>> 16;
      if (word < 0) word = 0;
      if (word > ((wide_t'(1) <<< 48) - 1)) word = (wide_t'(1) <<< 48) - 1;
      code_freq = longint'(word);

      if (commit) begin
        f = f_plus;
        r = r_plus;
        p = p_plus;
        rate_word = carr_rate;
        w = w_plus;
        n0 = n_e;
        aid = aid_on;
        aid_freq_last = aid_freq;
        aid_rate_last = aid_rate;
      end
    endfunction

    function logic [31:0] status_word();
      logic [31:0] word = '0;
      word[7:0] = 8'(active.t);
      word[9:8] = 2'(active.mode);
      word[12] = active.enable;
      word[16] = pending_valid;
      word[23:20] = 4'(gen);
      word[24] = running;
      return word;
    endfunction

    function logic [LockStatusW-1:0] lock_word();
      logic [LockStatusW-1:0] word = '0;
      word[0] = active.enable && running;
      word[3] = bit_sync;
      word[4] = last_sec_sync;
      word[6:5] = 2'(active.mode);
      word[7] = pilot;
      word[15:8] = 8'(active.t);
      return word;
    endfunction
  endclass

  // The loop of one channel in double precision: real sums, atan and atan2 discriminators
  // and the estimator equations of the loop engine without register widths. It runs one
  // gain set, taken at the first period end after the start, on the data component with
  // intervals of at most one bit (no per-bit wipe-off) and no lost epochs.
  class trk_float_loop;
    gain_values_t gains;
    int t;
    int mode;
    int pll_states;
    int fll_states;
    bit pending_valid;
    bit active;

    // Sums of the interval
    real s_p[2], s_e[2], s_l[2], h1[2];
    int count;

    // Estimator, in cycles and chips per sample
    real f, r, p, w;
    longint n0;

    // Discriminator outputs of the last interval, phase and frequency in cycles
    real theta, nu, delta;

    function new();
      pending_valid = 0;
      active = 0;
      clear_sums();
    endfunction

    function void clear_sums();
      for (int k = 0; k < 2; k++) begin
        s_p[k] = 0.0;
        s_e[k] = 0.0;
        s_l[k] = 0.0;
        h1[k] = 0.0;
      end
      count = 0;
    endfunction

    function void start(chan_cmd_t cmd);
      f = real'(cmd.carr_freq) / (2.0 ** 48);
      r = real'(cmd.carr_rate) / (2.0 ** 58);
      p = 0.0;
      w = real'(cmd.code_freq) / (2.0 ** 48);
      n0 = longint'(cmd.start_index) - UpdateDelay;
      active = 0;
      clear_sums();
    endfunction

    function void load(loop_design_t d);
      gains = trk_gain_design::design_values(d);
      t = d.t;
      mode = d.mode;
      pll_states = (d.pll_states == 0) ? 1 : d.pll_states;
      fll_states = d.fll_states;
      pending_valid = 1;
    endfunction

    // One epoch of accumulators; returns 1 with the loop words when an interval closes
    function bit take_epoch(real taps[NumTaps][2], longint n_e, bit period_end,
                            output real carr_freq, output real carr_rate, output real code_freq);
      real h2[2];
      real mag_e, mag_l, f_minus, delta_f, eps;

      carr_freq = 0.0;
      carr_rate = 0.0;
      code_freq = 0.0;

      // Open loop until the set is taken, the estimator following the NCO
      if (!active) begin
        f += r * real'(n_e - n0);
        n0 = n_e;
        if (period_end && pending_valid) begin
          active = 1;
          pending_valid = 0;
          clear_sums();
        end
        return 0;
      end

      // Sums and the first half
      for (int k = 0; k < 2; k++) begin
        s_p[k] += taps[TapDataP][k];
        s_e[k] += taps[TapDataE][k];
        s_l[k] += taps[TapDataL][k];
        if (count < t / 2) h1[k] += taps[TapDataP][k];
        else if (t % 2 == 1 && count == t / 2) h1[k] += taps[TapDataHalf][k];
      end
      count++;
      if (count < t) return 0;

      // Discriminators
      for (int k = 0; k < 2; k++) h2[k] = s_p[k] - h1[k];
      theta = (mode == 0) ? 0.0 : phase_cycles(s_p[0], s_p[1]);
      nu = angle_cycles(h1[0] * h2[1] - h1[1] * h2[0], h1[0] * h2[0] + h1[1] * h2[1]);
      mag_e = $sqrt(s_e[0] * s_e[0] + s_e[1] * s_e[1]);
      mag_l = $sqrt(s_l[0] * s_l[0] + s_l[1] * s_l[1]);
      delta = (mag_e + mag_l > 0.0) ? (mag_e - mag_l) / (mag_e + mag_l) : 0.0;

      // Estimator
      f_minus = f + r * real'(n_e - n0);
      delta_f = ((pll_states >= 2) ? gains.gf * theta : 0.0)
                + ((fll_states >= 1) ? gains.hf * nu : 0.0);
      f = f_minus + delta_f;
      r += ((pll_states >= 3) ? gains.gr * theta : 0.0) + ((fll_states >= 2) ? gains.hr * nu : 0.0);
      w += gains.di * delta / 2.0;
      eps = theta + real'(UpdateDelay) * (delta_f - p);
      p = (mode == 1) ? gains.gc * eps : 0.0;
      n0 = n_e;
      clear_sums();

      carr_freq = f + p;
      carr_rate = r;
      code_freq = w + gains.dp * delta / 2.0;
      return 1;
    endfunction
  endclass

endpackage
