// Reference model of one adaptive channel in real arithmetic
package trk_adaptive_pkg;

  import lgn_pkg::*;
  import trk_model_pkg::*;

  localparam real Deg = 360.0;
  localparam real TwoPi = 2.0 * Pi;

  typedef enum int {
    AdIdle,
    AdPullIn,
    AdStart,
    AdAdaptive,
    AdFallback,
    AdReentry,
    AdLost
  } ad_mode_e;

  // Every rule and threshold of the channel. Times are in seconds, C/N0 in dB-Hz.
  typedef struct {
    // Signal
    real epoch_s;
    int period;
    bit pilot;
    bit two_comp;
    bit sec_code;
    real lambda;
    real carrier_hz;
    real code_slope;
    real dll_bn;

    // C/N0 meter and presence test
    real cn0_window_s;
    real cn0_settle_s;
    real presence_s;
    real presence_on;
    real presence_off;

    // Phase lock, false lock, slips
    real pld_on;
    real pld_off;
    int pld_shift;
    int pld_settle;
    real pld_k_sigma;
    real false_lock_thr;
    int false_lock_shift;
    bit fl_products;
    int fl_drops;
    int fl_meter;
    int fl_step;
    int fl_block;
    bit fl_start;
    int false_lock_hysteresis;
    real slip_thr;

    // Syncs
    int bit_nb;
    int bit_mb;
    int bit_watch;
    real sec_watch;
    int sec_w;
    real sec_m;

    // Mode machine
    real pll_cn0;
    real reentry_cn0;
    real lost_cn0;
    real pullin_time_s;
    real start_hold_s;
    real start_timeout_s;
    real lock_timeout_s;
    real lost_time_s;
    real k_pull;
    real k_hold;
    real k_out;
    real k_rehold;
    int reentry_fails;

    // Hold test
    real hold_limit_deg;
    real hold_margin_deg;
    real cn0t_floor[4];
    bit adaptive_floor;
    real fll_fraction;
    real assist_fraction;
    real assist_sigma_max;
    real bn_max;
    real bn_min;
    real bnt_max;
    real bnt_min;
    real entry_t_max_s;
    real cn0_step;

    // Loops
    int entry_order;
    bit entry_kalman;
    real entry_qa;
    int entry_fll;
    int adaptive_order;
    bit adaptive_kalman;
    int adaptive_fll;
    int pullin_fll;
    int fallback_fll;
    real pullin_bw[8];
    real fallback_half_s;
    real pullin_half_s;
    real fallback_half_min_s;
    real fallback_bw_need;
    int fallback_need_rule;
    int pullin_search;
    real fll_bw_min;
    real fll_sigma_max;
    real force_sigma_max;
    bit force_assist;
    int force_fll;
    int force_half;
    real force_floor;
    bit coast_absent;
    bit pullin_before_valid;
    bit t_snap;
    bit pullin_by_half;

    // Dynamics and oscillator
    real jerk;
    real gain_k;
    real qa_floor;
    int osc;
    real h0;
    real h_minus2;
  } ad_params_t;

  // One loop set in physical units
  typedef struct {
    bit valid;
    int t;
    real ti;
    int pll_states;
    bit kalman;
    real pll_bn;
    int fll_states;
    real fll_bw;
    real fll_bn;
    int fll_segment;
    real fll_spacing;
    gain_values_t g;
    real settle;
    real predicted_deg;
    bit open_loop;
  } ad_set_t;

  // One epoch's dump of the taps that the channel uses, in dump LSB
  typedef struct {
    real p[2];
    real h[2];
    real e[2];
    real l[2];
    real po[2];
    real ho[2];
    longint index;
    longint epoch;
    int sec_index;
    bit sec_chip;
  } ad_epoch_t;

  // Table III and V rows (2 level + osc), the gain unit's reset values
  class ad_tables;
    static real pif_b1[12] = '{0.257, 0.700, 0.166, 0.190, 0.140, 0.140, 0.103, 0.104, 0.076, 0.074, 0.052, 0.052};
    static real pif_mu1[12] = '{0.559, 0.583, 0.527, 0.487, 0.501, 0.473, 0.467, 0.459, 0.448, 0.438, 0.416, 0.415};
    static real kf_b1[12] = '{0.272, 0.719, 0.247, 0.279, 0.211, 0.213, 0.163, 0.163, 0.121, 0.124, 0.092, 0.090};
    static real kf_mu1[12] = '{0.567, 0.588, 0.555, 0.526, 0.537, 0.514, 0.511, 0.502, 0.492, 0.493, 0.482, 0.473};
    static real b2[12] = '{1.191, 0.313, 1.677, 1.981, 2.212, 2.858, 3.597, 4.110, 5.662, 5.910, 8.271, 8.433};
    static real mu2[12] = '{0.288, 0.258, 0.278, 0.179, 0.251, 0.181, 0.213, 0.183, 0.193, 0.184, 0.191, 0.187};
    static real b3[12] = '{0.133, 0.167, 0.133, 0.167, 0.246, 0.263, 0.420, 0.659, 0.420, 0.659, 1.049, 1.049};
    static real mu3[12] = '{0.314, 0.264, 0.314, 0.264, 0.279, 0.264, 0.264, 0.265, 0.264, 0.265, 0.264, 0.264};

    // PIF correction over log2(BN T), one column per form (pll1..3, fll1, fll2)
    static real pif_corr[61][5];
    static bit pif_loaded = 0;

    static function void load_pif(string path);
      int fd = $fopen(path, "r");
      string line;
      int row = 0;
      if (fd == 0) $fatal(1, "cannot open %s", path);
      while (!$feof(fd) && row < 61) begin
        real x, c1, c2, c3, c4, c5;
        if ($fgets(line, fd) == 0) break;
        if (line.len() == 0 || line[0] == "#" || line[0] == "l") continue;
        if ($sscanf(line, "%f,%f,%f,%f,%f,%f", x, c1, c2, c3, c4, c5) != 6) continue;
        pif_corr[row][0] = c1;
        pif_corr[row][1] = c2;
        pif_corr[row][2] = c3;
        pif_corr[row][3] = c4;
        pif_corr[row][4] = c5;
        row++;
      end
      $fclose(fd);
      if (row != 61) $fatal(1, "%s: %0d rows, expected 61", path, row);
      pif_loaded = 1;
    endfunction

    // A coefficient register of row r, word w
    static function void set_coefficient(int r, int w, real v);
      case (w)
        0: pif_b1[r] = v;
        1: pif_mu1[r] = v;
        2: kf_b1[r] = v;
        3: kf_mu1[r] = v;
        4: b2[r] = v;
        5: mu2[r] = v;
        6: b3[r] = v;
        default: mu3[r] = v;
      endcase
    endfunction

    // Design bandwidth of a form for a loop of bandwidth b at ti
    static function real design_bw(int form, real b, real ti);
      real x = b * ti;
      real lx, pos, frac;
      int k;
      if (x < 2.0 ** -10) x = 2.0 ** -10;
      if (x > 2.0 ** -2.5) x = 2.0 ** -2.5;
      if (!pif_loaded) return x / ti;
      lx = $ln(x) / $ln(2.0);
      pos = (lx + 10.0) * 8.0;
      k = $rtoi(pos);
      if (k > 59) k = 59;
      if (k < 0) k = 0;
      frac = pos - real'(k);
      return (pif_corr[k][form] * (1.0 - frac) + pif_corr[k + 1][form] * frac) * x / ti;
    endfunction
  endclass

  // Half a cycle over n samples in cycles/sample, by the specification's seed table and
  // Newton step (2^-64 units)
  function automatic real half_cycle_step(longint n);
    int lead = 0;
    longint m, i, x0, e, r;
    if (n <= 0) return 0.0;
    if (n > 64'(24'hFF_FFFF)) n = 64'(24'hFF_FFFF);
    while ((n >> (lead + 1)) != 0) lead++;
    m = n << (23 - lead);
    i = (m >> 15) - 256;
    x0 = (64'd4194304 + (513 + 2 * i)) / (2 * (513 + 2 * i));
    e = ((64'd1 << 25) - ((m * x0) >> 11)) & ((64'd1 << 25) - 1);
    r = ((x0 * e) >> 12) & ((64'd1 << 24) - 1);
    return real'(r) * (2.0 ** (39 - lead)) * (2.0 ** -64);
  endfunction

  function automatic real min_real(real a, real b);
    return (a < b) ? a : b;
  endfunction

  // Rule-of-thumb errors of the FLL-assisted-PLL paper

  // Allan deviation of the oscillator at tau
  function automatic real allan_dev(real h0, real h_minus2, real tau);
    return $sqrt(h0 / (2.0 * tau) + 2.0 * Pi * Pi * h_minus2 * tau / 3.0);
  endfunction

  // Predicted 1-sigma PLL error in degrees: thermal jitter, oscillator, and a third of the
  // dynamic stress error
  function automatic real pll_error_deg(ad_params_t prm, real cn0_dbhz, real ti, real bn, int order);
    real c = 10.0 ** (cn0_dbhz / 10.0);
    real thermal = Deg / TwoPi * $sqrt(bn / c * (1.0 + 1.0 / (2.0 * ti * c)));
    real allan = allan_dev(prm.h0, prm.h_minus2, 1.0 / bn);
    real osc_deg = ((order >= 3) ? 160.0 : 144.0) * allan * prm.carrier_hz / bn;
    real jerk_cycles = prm.jerk / prm.lambda;
    real stress;
    if (order >= 3) begin
      real w0 = bn / 0.7845;
      stress = Deg * jerk_cycles / (w0 * w0 * w0);
    end else begin
      // A two-state loop lags an acceleration; take the one a jerk builds in a time constant
      real w0 = bn / 0.53;
      stress = Deg * jerk_cycles / (w0 * w0 * w0);
    end
    return $sqrt(thermal * thermal + osc_deg * osc_deg) + stress / 3.0;
  endfunction

  // Predicted 1-sigma FLL error in Hz on halves th (F = 2, near threshold), with a third of
  // the dynamic stress error of a two-state FLL
  function automatic real fll_error_hz(ad_params_t prm, real cn0_dbhz, real th, real bw, int states);
    real c = 10.0 ** (cn0_dbhz / 10.0);
    real thermal = 1.0 / (TwoPi * th) * $sqrt(4.0 * 2.0 * bw / c * (1.0 + 1.0 / (th * c)));
    real w0 = (states >= 2) ? bw / 0.53 : 4.0 * bw;
    real stress = (states >= 2) ? (prm.jerk / prm.lambda) / (w0 * w0) : 0.0;
    return thermal + stress / 3.0;
  endfunction

  // Steady-state Kalman gain of an n-state PLL (phase, frequency, rate in cycles, Hz, Hz/s)
  function automatic void kalman_gain(int n, real ti, real qa, real lambda, real cn0_dbhz,
                                      output real k1, output real k2, output real k3);
    real c = 10.0 ** (cn0_dbhz / 10.0);
    real r = (1.0 + 1.0 / (2.0 * ti * c)) / (2.0 * ti * c) / (4.0 * Pi * Pi);
    real q0 = qa / (lambda * lambda);
    real a[3][3], q[3][3], p[3][3], m[3][3], tmp[3][3], kk[3], kprev[3];
    for (int i = 0; i < 3; i++)
      for (int j = 0; j < 3; j++) begin
        a[i][j] = (i == j) ? 1.0 : 0.0;
        q[i][j] = 0.0;
        p[i][j] = 0.0;
      end
    a[0][1] = ti; a[0][2] = ti * ti / 2.0; a[1][2] = ti;
    q[0][0] = q0 * ti ** 5 / 20.0; q[0][1] = q0 * ti ** 4 / 8.0; q[0][2] = q0 * ti ** 3 / 6.0;
    q[1][1] = q0 * ti ** 3 / 3.0; q[1][2] = q0 * ti * ti / 2.0; q[2][2] = q0 * ti;
    q[1][0] = q[0][1]; q[2][0] = q[0][2]; q[2][1] = q[1][2];
    for (int i = 0; i < 3; i++)
      for (int j = 0; j < 3; j++)
        if (i >= n || j >= n) begin
          a[i][j] = (i == j) ? 1.0 : 0.0;
          q[i][j] = 0.0;
        end
    for (int i = 0; i < 3; i++) kprev[i] = 0.0;
    for (int it = 0; it < 4000; it++) begin
      bit done = 1;
      for (int i = 0; i < 3; i++)
        for (int j = 0; j < 3; j++) begin
          tmp[i][j] = 0.0;
          for (int k = 0; k < 3; k++) tmp[i][j] += a[i][k] * p[k][j];
        end
      for (int i = 0; i < 3; i++)
        for (int j = 0; j < 3; j++) begin
          m[i][j] = q[i][j];
          for (int k = 0; k < 3; k++) m[i][j] += tmp[i][k] * a[j][k];
        end
      for (int i = 0; i < 3; i++) kk[i] = m[i][0] / (m[0][0] + r);
      for (int i = 0; i < 3; i++)
        for (int j = 0; j < 3; j++) p[i][j] = m[i][j] - kk[i] * m[0][j];
      for (int i = 0; i < n; i++) begin
        real d = kk[i] - kprev[i];
        if (d < 0.0) d = -d;
        if (d > 1.0e-7 * ((kk[i] < 0.0) ? -kk[i] : kk[i]) || it < 2) done = 0;
        kprev[i] = kk[i];
      end
      if (done) break;
    end
    k1 = kk[0];
    k2 = (n >= 2) ? kk[1] : 0.0;
    k3 = (n >= 3) ? kk[2] : 0.0;
  endfunction

  // Parameters of the reset values, for a signal kind: 0 GPS C/A, 1 E1 pilot, 2 L5 pilot
  function automatic ad_params_t default_params(int kind);
    ad_params_t prm;
    prm.epoch_s = (kind == 1) ? 4.0e-3 : 1.0e-3;
    prm.period = (kind == 0) ? 20 : (kind == 1) ? 25 : 20;
    prm.pilot = (kind != 0);
    prm.two_comp = (kind != 0);
    prm.sec_code = (kind != 0);
    prm.lambda = (kind == 2) ? 0.254828049 : 0.190293673;
    prm.carrier_hz = (kind == 2) ? 1176.45e6 : 1575.42e6;
    prm.code_slope = (kind == 1) ? (1.0 - 3.0 * 0.125) / 3.0 : 0.5;
    prm.dll_bn = 1.0;

    prm.cn0_window_s = 1.024;
    prm.cn0_settle_s = 0.256;
    prm.presence_s = 0.1;
    prm.presence_on = 22.0;
    prm.presence_off = 19.0;

    prm.pld_on = real'(16'h4CCD) / 65536.0;
    prm.pld_off = real'(16'h3333) / 65536.0;
    prm.pld_shift = 6;
    prm.pld_settle = 16;
    prm.pld_k_sigma = 3.0;
    prm.false_lock_thr = 4096.0 / 65536.0;
    prm.false_lock_shift = 5;
    prm.fl_products = 0;
    prm.fl_drops = 2;
    prm.fl_meter = 0;
    prm.fl_step = 1;
    prm.fl_block = 1;
    prm.fl_start = 1;
    prm.false_lock_hysteresis = 0;
    prm.slip_thr = 13107.0 / 65536.0;

    prm.bit_nb = 48;
    prm.bit_mb = 16;
    prm.bit_watch = 32;
    prm.sec_watch = 300.0;
    prm.sec_w = 32;
    prm.sec_m = 200.0;

    prm.pll_cn0 = 20.0;
    prm.reentry_cn0 = 20.0;
    prm.lost_cn0 = 20.0;
    prm.pullin_time_s = 0.075;
    prm.start_hold_s = 0.075;
    prm.start_timeout_s = 1.0;
    prm.lock_timeout_s = 0.5;
    prm.lost_time_s = 1.0;
    prm.k_pull = 1.0;
    prm.k_hold = 1.0;
    prm.k_out = 2.0;
    prm.k_rehold = 0.25;
    prm.reentry_fails = 3;

    prm.hold_limit_deg = 15.0;
    prm.hold_margin_deg = 40.0 / 16.0;
    prm.cn0t_floor[0] = 0.0;
    prm.cn0t_floor[1] = 0.0;
    prm.cn0t_floor[2] = 2.0;
    prm.cn0t_floor[3] = 2.0;
    prm.adaptive_floor = 1;
    prm.fll_fraction = 77.0 / 256.0;
    prm.assist_fraction = 38.0 / 256.0;
    prm.assist_sigma_max = 2.0;
    prm.bn_max = 50.0;
    prm.bn_min = 1.0;
    prm.bnt_max = 2.0 ** -2.5;
    prm.bnt_min = 2.0 ** -10;
    prm.entry_t_max_s = 0.020;
    prm.cn0_step = 0.5;

    prm.entry_order = 2;
    prm.entry_kalman = 0;
    prm.entry_qa = 0.0;
    prm.entry_fll = 2;
    prm.adaptive_order = 3;
    prm.adaptive_kalman = 0;
    prm.adaptive_fll = 2;
    prm.pullin_fll = 2;
    prm.fallback_fll = 2;
    prm.pullin_bw = '{10.0, 4.0, 8.0, 12.0, 12.0, 12.0, 12.0, 12.0};
    prm.fallback_half_s = 0.010;
    prm.pullin_half_s = 0.010;
    prm.fallback_half_min_s = 0.002;
    prm.fallback_bw_need = 4.0;
    prm.fallback_need_rule = 3;
    prm.pullin_search = 2;
    prm.fll_bw_min = 0.5;
    prm.fll_sigma_max = 15.0;
    prm.force_sigma_max = 5.0;
    prm.force_assist = 0;
    prm.force_fll = 1;
    prm.force_half = 4;
    prm.force_floor = 0.0;
    prm.coast_absent = 1;
    prm.pullin_before_valid = 0;
    prm.t_snap = 1;
    prm.pullin_by_half = 1;

    prm.jerk = 0.0;
    prm.gain_k = 1.0;
    prm.qa_floor = 0.01;
    prm.osc = 0;
    prm.h0 = 1.0e-21;
    prm.h_minus2 = 2.0e-20;
    return prm;
  endfunction

  // One adaptive channel: meter, detectors, syncs, mode machine, gain rules and loop
  class trk_adaptive_chan;
    ad_params_t prm;
    ad_mode_e mode;

    // Estimator in cycles and chips per sample
    real f, r, p, w;
    longint n0;

    // False-lock step asked by the last interval's detector, and the one waiting for the next
    // update whose set has the loop enabled. The estimator keeps what the interval asked and
    // what it took, in cycles per sample, for the lock-step check.
    int step_asked;
    int step_waiting;
    int step_new;
    real step_taken;
    int steps_asked;
    int steps_taken;

    // Intervals left in which a claim is blocked after a step
    int step_block;

    // Active and next loop sets
    ad_set_t active;
    ad_set_t entry;
    real entry_cn0;
    real adaptive_cn0;
    bit adaptive_sync;
    ad_set_t adaptive;

    // Interval sums
    real s_p[2], s_e[2], s_l[2], h1[2], b_p[2], b_e[2], b_l[2];
    real x_sum, d_sum;
    int count;
    real nu_spread;
    real nu_rounding;

    // Discriminator outputs of the last interval, cycles
    real theta, nu, delta, theta_prev;

    // C/N0 meter: the current block and the three before it
    real blk_s[4], blk_n[4];
    int blk_fill;
    int blk_len;
    int blocks_done;
    longint epochs_seen;
    real cn0;
    bit cn0_valid;

    // C/N0 of the epoch with the bit sync it started with. The specification leaves open
    // whether a declaration or a watch clear reaches the meter in its own epoch.
    real cn0_before_sync;
    bit bit_sync_before;
    real noise;
    real prev_p[2];
    real prev_raw[2];
    bit prev_seen;
    bit entry_gains;

    // Presence test
    real pres_sum;
    real pres_noise;
    real pres_level;
    int pres_count;
    int pres_len;
    bit present;
    bit present_known;

    // The gain status of the epoch that fills a window can still show the state before it, so
    // that state is kept beside the decision that set it
    bit absent_reported;
    bit near_reported;
    bit near_last_window;
    bit pres_decided;

    // Phase lock detector
    real d_on, d_off;
    int pld_count;
    real n_eff;
    bit claimed;
    bit claimed_once;
    real lock_time;
    real f_lock;
    real f_cross;
    real f_dot;
    bit false_lock;
    bit fl_strong;
    int slips;

    // Bit sync
    int hist[20];
    bit bit_sync;
    int bit_phase;

    // Secondary sync
    bit sec_sync;
    int sec_offset;
    int sec_slips_left;

    // A host correction ends the search at the next epoch, and its sync counts as settled, for
    // the meter and the watch, 63 epochs later
    bit host_pending;
    bit host_corrected;
    int sec_settle_wait;
    real score[32];
    int sec_pairs;
    bit chip_seen[32];
    bit chip_of[32];
    int prev_sec_index;

    // Mode times
    real time_in_state;
    real fll_time;
    real low_time;
    real time_s;
    int fails;
    bit fll_running;

    // Hold state of the PLL: 0 unknown, 1 pass, 2 fail
    int hold_state;

    // Decisions of the last interval that fell within the specification's tolerance of a
    // threshold, where either outcome is correct
    bit near_presence;
    bit near_claim;
    bit near_hold;
    bit near_wait;

    // Decision that a lock-step check imposes on the next interval's checks, -1 for none
    int forced_mode = -1;

    // Extra width of the FLL wait's tolerance, for a check that cannot see which set ran
    real fll_slack = 0.0;

    // Beside a design, the bank applies the declared offset, and the dump's own chip wipes the
    // code. Alone, the model wipes with its own offset instead.
    bit wipe_by_dump = 0;

    // Milestones, -1 until reached
    real t_bit_sync, t_sec_sync, t_first_claim, t_adaptive, t_raised, t_lost;
    int fallbacks;
    int reentries;
    int claims;
    int intervals;
    int claim_intervals;
    real max_t;

    function new(ad_params_t prm);
      this.prm = prm;
      mode = AdIdle;
    endfunction

    // Start from the channel command's words
    function void start(real freq, real rate, real code, longint start_index);
      f = freq;
      r = rate;
      p = 0.0;
      w = code;
      n0 = start_index - UpdateDelay;
      step_asked = 0;
      step_waiting = 0;
      step_new = 0;
      step_taken = 0.0;
      mode = AdPullIn;
      clear_sums();
      theta = 0.0;
      nu = 0.0;
      delta = 0.0;
      theta_prev = 0.0;
      foreach (blk_s[k]) begin
        blk_s[k] = 0.0;
        blk_n[k] = 0.0;
      end
      blk_fill = 0;
      begin
        int a = $rtoi($ln(prm.cn0_window_s / prm.epoch_s) / $ln(2.0) + 0.5);
        int b = (a >= 2) ? a - 2 : 0;
        blk_len = 1 << b;
      end
      blocks_done = 0;
      epochs_seen = 0;
      cn0 = 0.0;
      cn0_valid = 0;
      noise = 0.0;
      prev_seen = 0;
      pres_sum = 0.0;
      pres_noise = 0.0;
      pres_level = 0.0;
      pres_count = 0;
      pres_len = $rtoi(prm.presence_s / prm.epoch_s + 0.5);
      if (pres_len < 1) pres_len = 1;
      present = 0;
      present_known = 0;
      absent_reported = 0;
      near_reported = 0;
      near_last_window = 0;
      pres_decided = 0;
      restart_pld();

      // A start runs the false-lock block while the filter fills (fl_start)
      if (prm.fl_start) step_block = 1 << prm.false_lock_shift;
      slips = 0;
      foreach (hist[k]) hist[k] = 0;
      bit_sync = 0;
      bit_phase = 0;
      sec_sync = 0;
      sec_offset = 0;
      sec_slips_left = 0;
      host_pending = 0;
      host_corrected = 0;
      sec_settle_wait = 0;
      foreach (score[k]) score[k] = 0.0;
      foreach (chip_seen[k]) chip_seen[k] = 0;
      sec_pairs = 0;
      prev_sec_index = -1;
      time_in_state = 0.0;
      fll_time = 0.0;
      low_time = 0.0;
      time_s = 0.0;
      fails = 0;
      fll_running = 0;
      hold_state = 0;
      clear_near();
      t_bit_sync = -1.0;
      t_sec_sync = -1.0;
      t_first_claim = -1.0;
      t_adaptive = -1.0;
      t_raised = -1.0;
      t_lost = -1.0;
      fallbacks = 0;
      reentries = 0;
      claims = 0;
      steps_asked = 0;
      steps_taken = 0;
      intervals = 0;
      claim_intervals = 0;
      max_t = 0.0;
      entry.valid = 0;
      adaptive.valid = 0;
      adaptive_cn0 = -100.0;
      entry_memo_cn0 = -100.0;
      fll_memo_cn0 = '{-100.0, -100.0};
      active = fll_set(1);
    endfunction

    function void clear_near();
      near_presence = 0;
      near_claim = 0;
      near_hold = 0;
      near_wait = 0;
    endfunction

    function void clear_sums();
      for (int k = 0; k < 2; k++) begin
        s_p[k] = 0.0; s_e[k] = 0.0; s_l[k] = 0.0; h1[k] = 0.0;
        b_p[k] = 0.0; b_e[k] = 0.0; b_l[k] = 0.0;
      end
      x_sum = 0.0;
      d_sum = 0.0;
      count = 0;
      nu_spread = 0.0;
    endfunction

    function void restart_pld();
      d_on = 0.0;
      d_off = 0.0;
      pld_count = 0;
      n_eff = 0.0;
      claimed = 0;
      claimed_once = 0;
      lock_time = 0.0;
      f_lock = 0.0;
      f_cross = 0.0;
      f_dot = 0.0;
      false_lock = 0;
      fl_strong = 0;
      step_block = 0;
    endfunction

    // Sync state

    function bit synced();
      if (prm.sec_code) return sec_sync;
      return bit_sync;
    endfunction

    // Epochs from the start of the bit or secondary period. The secondary phase follows the
    // dumps' code index, which the bank moves when the design corrects it.
    longint index_epoch = 0;
    int index_sec = 0;
    function int period_phase(longint epoch);
      if (prm.sec_code) begin
        longint at = longint'(index_sec) + (epoch - index_epoch) + longint'(sec_offset);
        at = at % longint'(prm.period);
        if (at < 0) at += longint'(prm.period);
        return int'(at);
      end
      return int'((epoch - longint'(bit_phase) + 64'd1000000 * longint'(prm.period)) % longint'(prm.period));
    endfunction

    // T fitted to the period and to what sync allows, from a request in epochs
    function int fit_t(int request);
      int pb = prm.period;
      if (request < 1) request = 1;
      if (request > 200) request = 200;
      if (pb <= 1) return prm.pilot ? request : 1;
      if (!synced()) return 1;
      if (request >= pb) return pb * (request / pb);
      for (int t = request; t >= 1; t--) if (pb % t == 0) return t;
      return 1;
    endfunction

    // Sets

    function real settle_of(int states, real bn);
      if (bn <= 0.0) return 0.0;
      case (states)
        1: return 0.750 / bn;
        2: return 2.249 / bn;
        default: return 15.851 / bn;
      endcase
    endfunction

    function real qa_now(real ti);
      real qa = prm.gain_k * prm.gain_k * prm.jerk * prm.jerk * ti;
      return (qa > prm.qa_floor) ? qa : prm.qa_floor;
    endfunction

    function int table_row(real ti);
      real qa = qa_now(ti);
      real bounds[5] = '{0.0316, 0.316, 3.16, 31.6, 316.0};
      int level = 0;
      foreach (bounds[k]) if (qa >= bounds[k]) level = k + 1;
      return 2 * level + prm.osc;
    endfunction

    function void gains_of(ref ad_set_t set);
      loop_design_t d;
      d.t = set.t;
      d.mode = (set.pll_states > 0) ? 1 : 0;
      d.pll_states = (set.pll_states > 0) ? set.pll_states : 1;
      d.fll_states = set.fll_states;
      d.pll_bn = (set.pll_states > 0 && !set.kalman)
                 ? ad_tables::design_bw(set.pll_states - 1, set.pll_bn, set.ti) : 0.0;
      d.fll_bw = (set.fll_states > 0)
                 ? ad_tables::design_bw(2 + set.fll_states, set.fll_bw, set.ti) : 0.0;
      d.dll_bn = prm.dll_bn;
      d.dll_states = 1;
      d.interval_s = set.ti;
      d.fll_spacing_s = set.fll_spacing;
      d.code_slope = prm.code_slope;
      set.g = trk_gain_design::design_values(d);
      if (set.pll_states > 0 && set.kalman) begin
        real k1, k2, k3;
        real qa = qa_now(set.ti);
        if (qa < prm.entry_qa && entry_gains) qa = prm.entry_qa;
        kalman_gain(set.pll_states, set.ti, qa, prm.lambda, cn0, k1, k2, k3);
        set.g.gc = k1 * SamplePeriod / set.ti;
        set.g.gf = k2 * SamplePeriod;
        set.g.gr = k3 * SamplePeriod * SamplePeriod;
      end
      if (set.fll_states == 0) begin
        set.g.hf = 0.0;
        set.g.hr = 0.0;
      end
    endfunction

    // Equivalent bandwidth of a Kalman PLL, from its integrator gains
    function real kalman_bn(int states, real ti, real qa);
      real k1, k2, k3;
      kalman_gain(states, ti, qa, prm.lambda, cn0, k1, k2, k3);
      if (states >= 3 && k3 > 0.0) return 0.7845 * ((k3 / ti) ** (1.0 / 3.0));
      if (states == 2 && k2 > 0.0) return 0.53 * $sqrt(k2 / ti);
      return k1 / ti / 4.0;
    endfunction

    function void set_fll_spacing(ref ad_set_t set);
      set.fll_segment = (!prm.pilot && bit_sync && set.t > prm.period) ? prm.period : set.t;
      set.fll_spacing = real'(set.fll_segment) * prm.epoch_s / 2.0;
    endfunction

    // FLL-only set of pull-in and fallback, gain zero where the FLL fails the test or the
    // signal is absent
    function ad_set_t fll_set(bit fallback);
      ad_set_t set;
      // Half search from the least half up. A fallback half must keep the lower of Bneed and the
      // rule's bandwidth with the FLL test limit of the longest half (need_rule 3); a pull-in
      // half keeps Bneed on its own limit (pullin_search 2). Rules 0 to 2 and pullin_search 0
      // and 1 are the ones weighed against them.
      if ((fallback || prm.pullin_search != 0) && prm.fallback_half_min_s < prm.fallback_half_s
          && cn0_valid) begin
        real quiet = 0.0;
        real long_th = fll_set_at(fallback, prm.fallback_half_s).fll_spacing;
        int need_rule = (!fallback && prm.pullin_search == 2) ? 0 : prm.fallback_need_rule;
        if (need_rule == 2) quiet = min_real(prm.fll_fraction / (12.0 * long_th), prm.fll_sigma_max);
        for (real half = prm.fallback_half_min_s; half < prm.fallback_half_s; half *= 2.0) begin
          real need = prm.fallback_bw_need;
          set = fll_set_at(fallback, half, (need_rule == 3) ? long_th : 0.0);
          if (need_rule > 0 && rule_bw < need) need = rule_bw;
          if (need_rule == 2
              && fll_error_hz(prm, cn0, set.fll_spacing, tested_bw, set.fll_states) > quiet)
            continue;
          if (tested_bw >= need && tested_bw > 0.0) return set;
        end
      end
      return fll_set_at(fallback, fallback ? prm.fallback_half_s : prm.pullin_half_s);
    endfunction

    // Rule bandwidth, and the bandwidth after the FLL test that the half search judges, before
    // an absent signal takes the loop away
    real rule_bw;
    real tested_bw;
    function ad_set_t fll_set_at(bit fallback, real half, real limit_th = 0.0);
      ad_set_t set = '{default: 0};
      int request = $rtoi(2.0 * half / prm.epoch_s + 0.001);
      real bw;
      int states = fallback ? prm.fallback_fll : prm.pullin_fll;
      set.valid = 1;
      set.t = (fallback || prm.pullin_by_half) ? fit_t(request) : 1;
      set.ti = real'(set.t) * prm.epoch_s;
      set.pll_states = 0;
      set.fll_states = states;
      set_fll_spacing(set);
      if (!cn0_valid) bw = prm.pullin_before_valid ? prm.pullin_bw[0] : 0.0;
      else if (fallback) begin
        int row = table_row(set.ti);
        real c = 10.0 ** (cn0 / 10.0);
        bw = ad_tables::b3[row] * (c ** ad_tables::mu3[row]);
      end else begin
        int k = $rtoi($floor((cn0 - 22.0) / 2.0));
        if (k < 1) k = 1;
        if (k > 7) k = 7;
        bw = prm.pullin_bw[k];
      end
      rule_bw = bw;

      // The widest bandwidth up to that one which passes the FLL test
      bw = fll_widest(bw, set.fll_spacing, states, 0.0, limit_th);
      tested_bw = bw;
      if (prm.coast_absent && present_known && !present) bw = 0.0;
      set.fll_bw = bw;

      // The set's bn and settling time are those of the clamped design product
      if (bw > 0.0) begin
        real x = bw * set.ti;
        if (x < prm.bnt_min) x = prm.bnt_min;
        if (x > prm.bnt_max) x = prm.bnt_max;
        set.fll_bn = x / set.ti;
      end
      if (bw == 0.0) set.fll_states = 0;
      set.settle = settle_of(states, set.fll_bn);
      gains_of(set);
      return set;
    endfunction

    // The widest FLL bandwidth up to bw whose predicted jitter passes the FLL test, under its
    // own cap unless another is given
    function real fll_widest(real bw, real th, int states, real cap = 0.0, real limit_th = 0.0);
      real limit = prm.fll_fraction / (12.0 * ((limit_th > 0.0) ? limit_th : th));
      real sigma = (cap > 0.0) ? cap : prm.fll_sigma_max;
      if (limit > sigma) limit = sigma;
      if (!cn0_valid) return bw;
      while (bw > 0.0 && fll_error_hz(prm, cn0, th, bw, states) > limit) begin
        bw *= 0.8;
        if (bw < prm.fll_bw_min) bw = 0.0;
      end
      return bw;
    endfunction

    // Does a PLL at ti and bn hold, by the rule of thumb and the C/N0 T floor
    function bit holds(real ti, real bn, int order, output real predicted, input bit floor = 1);
      real c = 10.0 ** (cn0 / 10.0);
      predicted = pll_error_deg(prm, cn0, ti, bn, order);
      if (floor && c * ti < prm.cn0t_floor[order]) return 0;
      return predicted <= prm.hold_limit_deg - prm.hold_margin_deg;
    endfunction

    // States of an entry set's assist. With entry_fll at 0 it follows the adaptive rule, so a
    // set of one epoch has none.
    function int entry_assist_states(int t);
      if (prm.entry_fll != 0) return prm.entry_fll;
      return (t > 1) ? prm.adaptive_fll : 0;
    endfunction

    // Assist of a PLL set, where its own jitter on the halves is small
    function void add_assist(ref ad_set_t set, input int states);
      int row = table_row(set.ti);
      real c = 10.0 ** (cn0 / 10.0);
      set_fll_spacing(set);
      set.fll_states = 0;
      set.fll_bw = 0.0;
      if (states == 0) return;
      set.fll_bw = ad_tables::b3[row] * (c ** ad_tables::mu3[row]);
      if (fll_error_hz(prm, cn0, set.fll_spacing, set.fll_bw, states)
          <= min_real(prm.assist_fraction / (12.0 * set.fll_spacing), prm.assist_sigma_max))
        set.fll_states = states;
      else set.fll_bw = 0.0;
    endfunction

    // Entry set: the longest T that sync allows with a passing BN, and the widest such BN
    function ad_set_t entry_search();
      ad_set_t set = '{default: 0};
      int candidates[$];
      set.valid = 0;
      if (!cn0_valid) return set;
      for (int t = 200; t >= 1; t--)
        if (fit_t(t) == t && real'(t) * prm.epoch_s <= prm.entry_t_max_s + 1.0e-9) candidates.push_back(t);
      foreach (candidates[i]) begin
        real ti = real'(candidates[i]) * prm.epoch_s;
        real predicted;
        if (prm.entry_kalman) begin
          real qa = qa_now(ti);
          real bn;
          if (qa < prm.entry_qa) qa = prm.entry_qa;
          bn = kalman_bn(prm.entry_order, ti, qa);
          if (holds(ti, bn, prm.entry_order, predicted)) begin
            set.valid = 1;
            set.t = candidates[i];
            set.ti = ti;
            set.pll_bn = bn;
            set.predicted_deg = predicted;
            break;
          end
        end else begin
          real bn = prm.bn_max;
          real low = prm.bnt_min / ti;
          if (bn > prm.bnt_max / ti) bn = prm.bnt_max / ti;
          if (low < prm.bn_min) low = prm.bn_min;
          while (bn >= low) begin
            if (holds(ti, bn, prm.entry_order, predicted)) begin
              set.valid = 1;
              set.t = candidates[i];
              set.ti = ti;
              set.pll_bn = bn;
              set.predicted_deg = predicted;
              break;
            end
            bn *= 0.917;
          end
          if (set.valid) break;
        end
      end
      if (!set.valid) return set;
      set.pll_states = prm.entry_order;
      set.kalman = prm.entry_kalman;
      add_assist(set, entry_assist_states(set.t));
      set.settle = settle_of(set.kalman ? 2 : set.pll_states, set.pll_bn);
      entry_gains = 1;
      gains_of(set);
      entry_gains = 0;
      return set;
    endfunction

    // The search is repeated only when C/N0 has moved by a step or sync has changed
    ad_set_t entry_memo;
    real entry_memo_cn0 = -100.0;
    bit entry_memo_sync = 0;
    bit entry_memo_near = 0;

    // Near-threshold marks cost extra hold tests, so only a lock-step check asks for them
    bit mark_near = 0;
    function ad_set_t cached_entry();
      real move = cn0 - entry_memo_cn0;
      if (move < 0.0) move = -move;
      if (move > prm.cn0_step / 4.0 || entry_memo_sync != synced()) begin
        entry_memo = entry_search();
        entry_memo_cn0 = cn0;
        entry_memo_sync = synced();
        entry_memo_near = mark_near && hold_margin_flips();
      end
      return entry_memo;
    endfunction

    // FLL-only sets, likewise
    ad_set_t fll_memo[2];
    real fll_memo_cn0[2] = '{-100.0, -100.0};
    bit fll_memo_key[2][3];
    function ad_set_t cached_fll(bit fallback);
      real move = cn0 - fll_memo_cn0[fallback];
      if (move < 0.0) move = -move;
      if (move > 0.1 || fll_memo_key[fallback][0] != synced() || fll_memo_key[fallback][1] != present
          || fll_memo_key[fallback][2] != cn0_valid || fll_memo_cn0[fallback] < -50.0) begin
        fll_memo[fallback] = fll_set(fallback);
        fll_memo_cn0[fallback] = cn0;
        fll_memo_key[fallback][0] = synced();
        fll_memo_key[fallback][1] = present;
        fll_memo_key[fallback][2] = cn0_valid;
      end
      return fll_memo[fallback];
    endfunction

    // Adaptive set at T_opt and BN_opt, or the entry set where that does not hold
    function ad_set_t adaptive_set();
      ad_set_t set = '{default: 0};
      real c = 10.0 ** (cn0 / 10.0);
      int row;
      real t_opt, bn, predicted;
      row = table_row(active.ti);
      t_opt = (prm.adaptive_kalman ? ad_tables::kf_b1[row] : ad_tables::pif_b1[row])
              * (c ** -(prm.adaptive_kalman ? ad_tables::kf_mu1[row] : ad_tables::pif_mu1[row]));
      set.valid = 1;

      // A request within 2^-12 of a whole number may round either way, and the model takes the
      // whole number unless told otherwise
      begin
        real epochs = t_opt / prm.epoch_s;
        int request = $rtoi($floor(epochs));
        if (prm.t_snap && real'(request + 1) - epochs <= epochs * (2.0 ** -12)) request++;
        set.t = fit_t(request);
      end
      set.ti = real'(set.t) * prm.epoch_s;
      bn = ad_tables::b2[row] * (c ** ad_tables::mu2[row]);
      if (bn * set.ti > prm.bnt_max) bn = prm.bnt_max / set.ti;
      if (bn * set.ti < prm.bnt_min) bn = prm.bnt_min / set.ti;
      set.pll_states = prm.adaptive_order;
      set.kalman = prm.adaptive_kalman;
      set.pll_bn = prm.adaptive_kalman ? kalman_bn(set.pll_states, set.ti, qa_now(set.ti)) : bn;
      if (!holds(set.ti, set.pll_bn, set.pll_states, predicted, prm.adaptive_floor)) begin
        set = entry_search();
        return set;
      end
      set.predicted_deg = predicted;
      add_assist(set, (set.t > 1) ? prm.adaptive_fll : 0);

      // A Kalman PLL settles as a two-state loop at the unclamped bandwidth of its row
      set.settle = set.kalman ? settle_of(2, ad_tables::b2[row] * (c ** ad_tables::mu2[row]))
                              : settle_of(set.pll_states, set.pll_bn);
      gains_of(set);
      return set;
    endfunction

    // Mode changes

    function void enter(ad_mode_e next);
      if (next == AdFallback) fallbacks++;
      if (next == AdReentry) reentries++;
      if (next == AdAdaptive && t_adaptive < 0.0) t_adaptive = time_s;
      if (next == AdLost && t_lost < 0.0) t_lost = time_s;
      if (next == AdStart || next == AdReentry) restart_pld();
      mode = next;
      time_in_state = 0.0;
      fll_time = 0.0;
      adaptive_cn0 = -100.0;
      hold_state = 0;
    endfunction

    // Sync dropped by a watch: the histogram is kept, the secondary search starts again
    function void drop_sync();
      if (prm.sec_code) clear_syncs();
      else bit_sync = 0;
    endfunction

    function void clear_syncs();
      bit_sync = 0;
      sec_sync = 0;
      sec_offset = 0;
      sec_slips_left = 0;
      host_pending = 0;
      host_corrected = 0;
      sec_settle_wait = 0;
      foreach (hist[k]) hist[k] = 0;
      foreach (score[k]) score[k] = 0.0;
      sec_pairs = 0;
    endfunction

    // Checks after each interval's detector update. The waits scale with the settling time
    // of the set that ran the interval.
    function void step_mode(real ti);
      real w_pull, w_hold, w_out;
      bit ready;
      ad_mode_e next = mode;
      time_in_state += ti;
      if (fll_running) fll_time += ti;
      if (cn0_valid && cn0 < prm.lost_cn0) low_time += ti;
      else low_time = 0.0;
      w_pull = prm.k_pull * active.settle;
      if (w_pull < prm.pullin_time_s) w_pull = prm.pullin_time_s;
      w_hold = ((mode == AdStart) ? prm.k_hold : prm.k_rehold) * active.settle;
      if (w_hold < prm.start_hold_s) w_hold = prm.start_hold_s;
      w_out = prm.k_out * active.settle;
      if (mode == AdStart && w_out < prm.start_timeout_s) w_out = prm.start_timeout_s;
      if (mode == AdReentry && w_out < prm.lock_timeout_s) w_out = prm.lock_timeout_s;
      ready = cn0_valid && fll_time >= w_pull && (!present_known || present) && hold_state == 1;

      // A wait that one interval decides may end an interval early or late, because the
      // lock unit counts whole milliseconds of a settling time that the model keeps in full
      if (near_bound(low_time, prm.lost_time_s, ti)) near_wait = 1;
      case (mode)
        AdPullIn, AdFallback: if (near_bound(fll_time, w_pull, ti + fll_slack)) near_wait = 1;
        AdStart, AdReentry: if (near_bound(lock_time, w_hold, ti) || near_bound(time_in_state, w_out, ti))
          near_wait = 1;
        AdAdaptive: if (near_bound(time_in_state, prm.lock_timeout_s, ti)) near_wait = 1;
        default: ;
      endcase

      if (mode != AdLost && mode != AdIdle && low_time >= prm.lost_time_s) next = AdLost;
      else case (mode)
        AdPullIn: if (ready && cn0 >= prm.pll_cn0) next = AdStart;
        AdFallback: if (ready && cn0 >= prm.reentry_cn0) next = AdReentry;
        AdStart, AdReentry: begin
          if (claimed && lock_time >= w_hold) next = AdAdaptive;
          else if (time_in_state >= w_out) next = AdFallback;
        end
        AdAdaptive: begin
          if (!claimed && (claimed_once || time_in_state >= prm.lock_timeout_s)) next = AdFallback;
          else if (hold_state == 2) next = AdFallback;
        end
        default: ;
      endcase

      // A lock-step check may steer the decision onto the one the design took
      if (forced_mode >= 0) next = ad_mode_e'(forced_mode);
      if (next == mode) return;
      if (mode == AdReentry && next == AdAdaptive) fails = 0;
      if (mode == AdReentry && next == AdFallback && (!present_known || present)) begin
        fails++;
        if (prm.reentry_fails > 0 && fails >= prm.reentry_fails) begin
          fails = 0;
          clear_syncs();
        end
      end
      enter(next);
    endfunction

    function bit near_bound(real value, real bound, real ti);
      return value >= bound - ti - 1.0e-3 && value < bound + ti + 1.0e-3;
    endfunction

    // The full solve of a status: the set of the mode and, in PullIn, Fallback and Adaptive, the
    // hold result. The hold test is repeated with the limits a little either side, so that a
    // decision at a threshold is marked as one that may go either way.
    function ad_set_t solve_set(ad_mode_e for_mode);
      ad_set_t set;
      case (for_mode)
        AdPullIn: set = cached_fll(0);
        AdFallback: set = cached_fll(1);
        AdStart, AdReentry: begin
          set = cached_entry();
          if (!set.valid) set = cached_fll(1);
        end
        AdAdaptive: begin
          real move = cn0 - adaptive_cn0;
          if (move < 0.0) move = -move;
          if (move > prm.cn0_step || adaptive_sync != synced()) begin
            adaptive = adaptive_set();
            adaptive_cn0 = cn0;
            adaptive_sync = synced();
          end
          set = adaptive.valid ? adaptive : cached_fll(1);
        end
        default: begin
          set = '{default: 0};
          set.t = 1;
          set.ti = prm.epoch_s;
        end
      endcase
      if (for_mode == AdPullIn || for_mode == AdFallback || for_mode == AdAdaptive) begin
        bit ok = (for_mode == AdAdaptive) ? adaptive.valid : cached_entry().valid;
        if (for_mode == mode) hold_state = ok ? 1 : 2;
        if (entry_memo_near) near_hold = 1;
      end
      return finish_set(set);
    endfunction

    // Does the hold result change with the limit 1/8 degree either side or C/N0 1/32 dB-Hz
    // either side
    function bit hold_margin_flips();
      ad_params_t keep = prm;
      real keep_cn0 = cn0;
      bit outcome[5];
      for (int k = 0; k < 5; k++) begin
        prm = keep;
        cn0 = keep_cn0;
        case (k)
          1: prm.hold_margin_deg = keep.hold_margin_deg + 0.125;
          2: prm.hold_margin_deg = keep.hold_margin_deg - 0.125;
          3: cn0 = keep_cn0 + 1.0 / 32.0;
          4: cn0 = keep_cn0 - 1.0 / 32.0;
          default: ;
        endcase
        outcome[k] = entry_search().valid;
      end
      prm = keep;
      cn0 = keep_cn0;
      for (int k = 1; k < 5; k++) if (outcome[k] != outcome[0]) return 1;
      return 0;
    endfunction

    // Set for the next interval in the present mode
    function ad_set_t next_set();
      return solve_set(mode);
    endfunction

    // Forced assist while false lock is flagged, and no running loop while the signal is absent
    function ad_set_t finish_set(ad_set_t set);
      if (set.pll_states > 0 && (false_lock || (prm.force_half == 4 && fl_strong)) && prm.force_assist) begin
        int k = $rtoi($floor((cn0 - 22.0) / 2.0));
        real th;
        if (k < 1) k = 1;
        if (k > 7) k = 7;
        set_fll_spacing(set);

        // While the strong flag is set (4) the test takes the longer of the set's half and the
        // fallback half, because on one-epoch halves it passes nothing below about 43 dB-Hz.
        // Weighed beside it: always the longer half (1), the fallback half only where the own
        // halves pass nothing (2), or the longer half while phase lock is claimed (3).
        th = set.fll_spacing;
        if ((prm.force_half == 1 || (prm.force_half == 3 && claimed) || (prm.force_half == 4 && fl_strong))
            && prm.fallback_half_s > th)
          th = prm.fallback_half_s;
        set.fll_bw = fll_widest(prm.pullin_bw[k], th, prm.force_fll, prm.force_sigma_max);
        if (prm.force_half == 2 && set.fll_bw == 0.0 && prm.fallback_half_s > th)
          set.fll_bw = fll_widest(prm.pullin_bw[k], prm.fallback_half_s, prm.force_fll,
                                  prm.force_sigma_max);

        // A floor under the test's bandwidth, weighed in the false-lock campaign
        if (set.fll_bw < prm.force_floor) set.fll_bw = prm.force_floor;
        set.fll_states = (set.fll_bw > 0.0) ? prm.force_fll : 0;
        gains_of(set);
      end
      if (set.pll_states > 0 && prm.coast_absent && present_known && !present) begin
        set.g.gc = 0.0;
        set.g.gf = 0.0;
        set.g.gr = 0.0;
        set.g.hf = 0.0;
        set.g.hr = 0.0;
      end
      return set;
    endfunction

    // Meter and presence, every epoch

    function void meter(ad_epoch_t ep, real pw[2]);
      real g[2], go[2], xn, xs;
      bit consecutive;
      for (int k = 0; k < 2; k++) begin
        g[k] = ep.p[k] - ep.h[k];
        go[k] = ep.po[k] - ep.ho[k];
      end
      xn = (ep.h[0] - g[0]) ** 2 + (ep.h[1] - g[1]) ** 2;
      consecutive = prev_seen && (prm.sec_code ? (sec_sync && sec_settle_wait == 0) : (prm.period >= 2))
                    && !(!prm.sec_code && bit_sync && period_phase(ep.epoch) == 0);

      // Meter rules under false lock, weighed in the false-lock campaign and not specified:
      // no epoch taken (1, or 4 only while phase lock is claimed), the magnitude of each
      // block's signal sum (2), or the in-phase term (3)
      if ((prm.fl_meter == 1 || (prm.fl_meter == 4 && claimed)) && false_lock) begin
        prev_p = pw;
        prev_seen = 1;
        presence(ep);
        return;
      end
      if (prm.fl_meter == 3 && false_lock) consecutive = 0;
      if (consecutive) xs = pw[0] * prev_p[0] + pw[1] * prev_p[1];
      else if (claimed) xs = pw[0] * pw[0] - xn / 2.0;
      else xs = 4.0 * (ep.h[0] * g[0] + ep.h[1] * g[1]);
      if (prm.two_comp) begin
        xn = (xn + (ep.ho[0] - go[0]) ** 2 + (ep.ho[1] - go[1]) ** 2) / 2.0;
        xs = (xs + 4.0 * (ep.ho[0] * go[0] + ep.ho[1] * go[1])) / 2.0;
      end
      prev_p = pw;
      prev_seen = 1;

      blk_s[blk_fill % 4] += xs;
      blk_n[blk_fill % 4] += xn;
      epochs_seen++;

      // Noise power of one epoch's prompt, held between the epoch counts 1, 2, 4 and so on
      // up to a block, and then between block ends, where it is the last block's mean
      if (epochs_seen <= blk_len && (epochs_seen & (epochs_seen - 1)) == 0) begin
        real n_all = 0.0;
        foreach (blk_n[k]) n_all += blk_n[k];
        noise = n_all / real'(epochs_seen);
      end else if (epochs_seen % blk_len == 0) noise = blk_n[blk_fill % 4] / real'(blk_len);
      if (epochs_seen % blk_len == 0) begin
        blk_fill++;
        blk_s[blk_fill % 4] = 0.0;
        blk_n[blk_fill % 4] = 0.0;
      end
      begin
        real s = 0.0, n = 0.0;
        real bias = 0.0;
        real bias_before = 0.0;
        foreach (blk_s[k]) begin
          bit magnitude = prm.fl_meter == 2 && false_lock;
          s += (magnitude && blk_s[k] < 0.0) ? -blk_s[k] : blk_s[k];
          n += blk_n[k];
        end
        if (!prm.sec_code && prm.period >= 2 && !bit_sync)
          bias = 10.0 * $log10(real'(prm.period) / real'(prm.period - 1));
        if (!prm.sec_code && prm.period >= 2 && !bit_sync_before)
          bias_before = 10.0 * $log10(real'(prm.period) / real'(prm.period - 1));
        if (s <= 0.0) cn0 = 0.0;
        else if (n <= 0.0) cn0 = 63.9;
        else cn0 = 10.0 * $log10(s / n) - 10.0 * $log10(prm.epoch_s) + bias;
        if (cn0 < 0.0) cn0 = 0.0;
        if (cn0 > 1023.0 / 16.0) cn0 = 1023.0 / 16.0;
        cn0_before_sync = cn0;
        if (cn0 > 0.0 && cn0 < 1023.0 / 16.0) cn0_before_sync = cn0 - bias + bias_before;
        if (real'(epochs_seen) * prm.epoch_s >= prm.cn0_settle_s - 1.0e-9) cn0_valid = 1;
      end
      presence(ep);
    endfunction

    // Presence: prompt power and noise summed over the window, then their ratio
    function void presence(ad_epoch_t ep);
      real ps;
      ps = ep.p[0] * ep.p[0] + ep.p[1] * ep.p[1];
      if (prm.two_comp) ps = (ps + ep.po[0] * ep.po[0] + ep.po[1] * ep.po[1]) / 2.0;
      if (noise > 0.0) begin
        pres_sum += ps;
        pres_noise += noise;
        pres_count++;
      end
      absent_reported = present_known && !present;
      near_reported = near_last_window;
      pres_decided = 0;
      if (pres_count >= pres_len) begin
        real level = (pres_sum > pres_noise)
                     ? 10.0 * $log10((pres_sum - pres_noise) / pres_noise) - 10.0 * $log10(prm.epoch_s)
                     : -1000.0;
        real level_edge = (present_known && present) ? prm.presence_off : prm.presence_on;
        pres_level = level;
        near_last_window = level - level_edge < 2.0 / 16.0 && level_edge - level < 2.0 / 16.0;
        if (near_last_window) near_presence = 1;
        pres_decided = 1;
        if (!present_known) present = level >= prm.presence_on;
        else if (present && level < prm.presence_off) present = 0;
        else if (!present && level >= prm.presence_on) present = 1;
        present_known = 1;
        pres_sum = 0.0;
        pres_noise = 0.0;
        pres_count = 0;
      end
    endfunction

    // Bit sync by histogram of sign changes
    function void bit_sync_epoch(ad_epoch_t ep, real pw[2], real last[2], bit have_last);
      int c, best, second, best_k;
      if (prm.sec_code || prm.period < 2 || !have_last) return;
      c = int'(ep.epoch % longint'(prm.period));
      if (pw[0] * last[0] + pw[1] * last[1] >= 0.0) return;
      if (hist[c] >= 255) foreach (hist[k]) hist[k] = hist[k] >> 1;
      hist[c]++;

      // Declaration and watch look at the bins only after a count
      best = -1;
      best_k = 0;
      for (int k = 0; k < prm.period; k++) if (hist[k] > best) begin
        best = hist[k];
        best_k = k;
      end
      second = 0;
      for (int k = 0; k < prm.period; k++) if (k != best_k && hist[k] > second) second = hist[k];
      if (!bit_sync && best >= prm.bit_nb && best - second >= prm.bit_mb) begin
        bit_sync = 1;
        bit_phase = best_k;
        if (t_bit_sync < 0.0) t_bit_sync = time_s;
      end else if (bit_sync && best_k != bit_phase && best - second >= prm.bit_watch) begin
        bit_sync = 0;
      end
    endfunction

    // Secondary sync by soft products against the code's chip changes
    function void sec_sync_epoch(ad_epoch_t ep, real raw[2], real last[2], bit have_last);
      int len = prm.period;
      real d, q;
      bit all_seen = 1;
      if (!prm.sec_code) return;
      chip_seen[ep.sec_index] = 1;
      chip_of[ep.sec_index] = ep.sec_chip;

      if (host_pending) begin
        host_pending = 0;
        if (!sec_sync && sec_slips_left == 0) begin
          sec_sync = 1;
          sec_offset = 0;
          host_corrected = 1;
          sec_settle_wait = 63;
          if (t_sec_sync < 0.0) t_sec_sync = time_s;
        end
      end
      if (sec_settle_wait > 0) begin
        sec_settle_wait--;
        if (sec_settle_wait == 0) restart_watch();
        return;
      end

      // A declaration of offset o sends o slips, one per epoch, and sets sync with the last
      if (sec_slips_left > 0) begin
        sec_slips_left--;
        if (sec_slips_left == 0) begin
          sec_sync = 1;
          restart_watch();
        end
        return;
      end
      for (int k = 0; k < len; k++) if (!chip_seen[k]) all_seen = 0;
      if (!have_last || !all_seen || !cn0_valid || prev_sec_index < 0
          || ep.sec_index != (prev_sec_index + 1) % len || noise <= 0.0) return;

      // Soft product in units of 1,024, scaled by the noise exponent of a 16-bit mantissa
      d = $floor((raw[0] * last[0] + raw[1] * last[1]) / 1024.0 + 0.5);
      begin
        int expo = (noise >= 65536.0) ? $rtoi($floor($ln(noise) / $ln(2.0) + 1.0e-12)) - 15 : 0;
        q = $floor(d / (2.0 ** (expo + 3)));
      end
      q = (q > 15.0) ? 15.0 : (q < -15.0) ? -15.0 : q;

      // Offsets count from the declared one, so that the watch looks for 0
      for (int o = 0; o < len; o++) begin
        int now = (ep.sec_index + sec_offset + o) % len;
        int prior = (ep.sec_index + sec_offset + o - 1 + len) % len;
        score[o] += (chip_of[now] == chip_of[prior]) ? q : -q;
      end
      sec_pairs++;
      if (sec_pairs % prm.sec_w == 0) begin
        int best_o = 0;
        real best = -1.0e30, second = -1.0e30;
        for (int o = 0; o < len; o++) if (score[o] > best) begin
          best = score[o];
          best_o = o;
        end
        for (int o = 0; o < len; o++) if (o != best_o && score[o] > second) second = score[o];
        if (!sec_sync && best - second >= prm.sec_m) begin
          sec_offset = best_o;
          sec_slips_left = best_o;
          sec_sync = (best_o == 0);
          restart_watch();
          if (t_sec_sync < 0.0) t_sec_sync = time_s;
          return;
        end
        if (sec_sync && best_o != 0 && best - second >= prm.sec_watch) begin
          sec_sync = 0;
          sec_offset = 0;
          host_corrected = 0;
          restart_watch();
          return;
        end
      end
      begin
        real top = 0.0;
        for (int o = 0; o < len; o++) if ((score[o] < 0.0 ? -score[o] : score[o]) > top)
          top = (score[o] < 0.0) ? -score[o] : score[o];
        if (top >= 1024.0) for (int o = 0; o < len; o++) score[o] = $floor(score[o] / 2.0);
      end
    endfunction

    // Scores from zero, for a new search or for the watch after a declaration. Pairs across the
    // bank's index slips are not consecutive, so the watch counts only after them.
    function void restart_watch();
      foreach (score[k]) score[k] = 0.0;
      sec_pairs = 0;
    endfunction

    // Phase lock, false lock and slips, every interval
    function void detectors(real ip, real qp, int t);
      real n_t = real'(t) * noise;
      real big = ((ip < 0.0) ? -ip : ip);
      real norm, x, y, sn, nn, var_z, a, sigma;
      int lead_p, lead_q;
      if (((qp < 0.0) ? -qp : qp) > big) big = (qp < 0.0) ? -qp : qp;

      // Prompt and noise scaled by 2^s, s = 14 - max(p, q), as the lock unit does
      lead_p = (big >= 1.0) ? $rtoi($floor($ln(big) / $ln(2.0) + 1.0e-12)) : 0;
      lead_q = (n_t >= 1.0) ? $rtoi($floor($floor($ln(n_t) / $ln(2.0) + 1.0e-12) / 2.0)) + 1 : 0;
      if (lead_q > 31) lead_q = 31;
      norm = 2.0 ** (-2 * (14 - ((lead_p > lead_q) ? lead_p : lead_q)));
      x = (ip * ip - qp * qp) / norm;
      y = (ip * ip + qp * qp - n_t) / norm;
      if (big == 0.0) y = 0.0;
      d_on = d_on + x - prm.pld_on * y - d_on / real'(1 << prm.pld_shift);
      d_off = d_off + x - prm.pld_off * y - d_off / real'(1 << prm.pld_shift);
      pld_count++;

      // Spread of D_on from the meter's noise and the effective filter length
      nn = (big == 0.0) ? 0.0 : n_t / norm;
      sn = (cn0_valid ? (10.0 ** (cn0 / 10.0)) * real'(t) * prm.epoch_s : 0.0) * nn;
      var_z = (nn * nn + 4.0 * sn * nn) * (1.0 + prm.pld_on * prm.pld_on);
      a = 1.0 - 1.0 / real'(1 << prm.pld_shift);
      n_eff = a * a * n_eff + 1.0;
      sigma = $sqrt(var_z * n_eff);
      if (!claimed && d_on > 0.0 && prm.pld_k_sigma > 0.0) begin
        real bound = prm.pld_k_sigma * prm.pld_k_sigma * var_z * n_eff;
        real gap = d_on * d_on - bound;
        if (gap < 0.0) gap = -gap;
        if (gap <= bound / 16.0) near_claim = 1;
      end

      // False lock on the filtered FLL discriminator, or on the angle of the filtered half
      // products, whose noise averages out where the angle of each product is noise alone
      if (step_block > 0) step_block--;
      f_lock = f_lock + nu - f_lock / real'(1 << prm.false_lock_shift);
      f_cross = f_cross + x_sum / norm - f_cross / real'(1 << prm.false_lock_shift);
      f_dot = f_dot + d_sum / norm - f_dot / real'(1 << prm.false_lock_shift);
      if (active.pll_states > 0) begin
        real angle = prm.fl_products ? angle_cycles(f_cross, f_dot)
                                     : f_lock / real'(1 << prm.false_lock_shift);
        real limit = prm.false_lock_thr;

        // Weighed: once set, the flag clears only below the threshold over 2^hysteresis
        if (false_lock) limit = limit / real'(1 << prm.false_lock_hysteresis);
        false_lock = ((angle < 0.0) ? -angle : angle) > limit;

        // Strong false lock: set above twice the threshold, cleared at or below half of it, so
        // that noise near the threshold seldom widens the forced assist and a real false lock
        // keeps it until the PLL can take over
        if ((angle < 0.0 ? -angle : angle) > 2.0 * prm.false_lock_thr) fl_strong = 1;
        else if ((angle < 0.0 ? -angle : angle) <= prm.false_lock_thr / 2.0) fl_strong = 0;

        // False-lock step: the strong flag asks the loop for a step of 1/(2T) toward the
        // signal and restarts the false-lock filter
        // A false lock blocks claims for 2^Cf intervals (fl_block 1). Restarting the NL count
        // instead (2) was weighed against it.
        if ((prm.fl_block == 1 || prm.fl_block == 3) && false_lock) step_block = 1 << prm.false_lock_shift;
        if (prm.fl_block == 2 && false_lock) pld_count = 0;

        if (prm.fl_step != 0 && fl_strong && !fixed) begin
          step_asked = (f_lock < 0.0) ? -1 : 1;
          f_lock = 0.0;
          f_cross = 0.0;
          f_dot = 0.0;
          false_lock = 0;
          fl_strong = 0;
          step_block = 1 << prm.false_lock_shift;
        end
      end else begin
        false_lock = 0;
        fl_strong = 0;
      end

      if (claimed) begin
        real jump = theta - theta_prev;
        jump = jump - $floor(jump + 0.5);
        if ((jump < 0.0 ? -jump : jump) > prm.slip_thr) begin
          slips++;
          lock_time = 0.0;
        end
      end

      // A claim held by a step is never near
      if (step_block > 0) near_claim = 0;
      if (!claimed && d_on > prm.pld_k_sigma * sigma && pld_count >= prm.pld_settle
          && (!cn0_valid || cn0 >= prm.lost_cn0) && !false_lock && step_block == 0
          && !(fl_strong && prm.fl_drops == 2)
          && !(prm.fl_block == 3 && pld_count < (1 << prm.false_lock_shift))) begin
        claimed = 1;
        claims++;
      end else if (claimed && (d_off < 0.0 || (false_lock && prm.fl_drops == 1) || (fl_strong && prm.fl_drops == 2)
                               || (cn0_valid && cn0 < prm.lost_cn0))) begin
        claimed = 0;
        lock_time = 0.0;
      end
      if (claimed) begin
        claimed_once = 1;
        lock_time += real'(t) * prm.epoch_s;
        if (t_first_claim < 0.0 && mode != AdPullIn && mode != AdFallback) t_first_claim = time_s;
      end
    endfunction

    // One epoch. Returns 1 with the loop words when an interval closes.
    function bit take_epoch(ad_epoch_t ep, output real carr_freq, output real carr_rate,
                            output real code_freq);
      return take_wiped(epoch_front(ep), carr_freq, carr_rate, code_freq);
    endfunction

    // Per-epoch part: secondary wipe-off, syncs, meter and presence. Returns the epoch with the
    // taps wiped, for the interval part.
    function ad_epoch_t epoch_front(ad_epoch_t ep);
      real pw[2], hw[2], ew[2], lw[2], raw[2], last_raw[2];
      bit have_last = prev_seen;
      real sign;
      ad_epoch_t wiped = ep;
      time_s += prm.epoch_s;
      index_epoch = ep.epoch;
      index_sec = ep.sec_index;

      // Secondary wipe-off with the model's own offset, learned chips
      sign = 1.0;
      if (prm.sec_code) begin
        int len = prm.period;
        int idx = (ep.sec_index + sec_offset) % len;
        if ((sec_sync && !wipe_by_dump) ? chip_of[idx] : ep.sec_chip) sign = -1.0;
      end
      for (int k = 0; k < 2; k++) begin
        raw[k] = ep.p[k];
        pw[k] = sign * ep.p[k];
        hw[k] = sign * ep.h[k];
        ew[k] = sign * ep.e[k];
        lw[k] = sign * ep.l[k];
      end
      last_raw = prev_raw;

      // Syncs look at consecutive prompts before the meter moves them on
      bit_sync_before = bit_sync;
      if (prm.sec_code) sec_sync_epoch(ep, raw, last_raw, have_last);
      else bit_sync_epoch(ep, pw, last_raw, have_last);
      prev_sec_index = ep.sec_index;
      prev_raw = raw;
      meter(ep, pw);
      wiped.p = pw;
      wiped.h = hw;
      wiped.e = ew;
      wiped.l = lw;
      return wiped;
    endfunction

    // Interval part on a wiped epoch. Returns 1 with the loop words when an interval closes.
    function bit take_wiped(ad_epoch_t ep, output real carr_freq, output real carr_rate,
                            output real code_freq);
      real pw[2], hw[2], ew[2], lw[2];
      int q, seg_len, j;
      bit wipe, segment_end;
      carr_freq = 0.0;
      carr_rate = 0.0;
      code_freq = 0.0;
      pw = ep.p;
      hw = ep.h;
      ew = ep.e;
      lw = ep.l;

      // Fixed set: open loop up to the first period start
      if (fixed && waiting) begin
        if (period_phase(ep.epoch) != 0) begin
          f += r * real'(ep.index - n0);
          n0 = ep.index;
          return 0;
        end
        waiting = 0;
      end

      // Sums and FLL halves, per bit when T spans several bits of a data component
      q = prm.pilot ? 0 : period_phase(ep.epoch);
      wipe = !prm.pilot && bit_sync && active.t > prm.period;
      if (wipe) begin
        seg_len = prm.period;
        j = q;
        for (int k = 0; k < 2; k++) begin
          b_p[k] += pw[k];
          b_e[k] += ew[k];
          b_l[k] += lw[k];
        end
      end else begin
        seg_len = active.t;
        j = count;
        for (int k = 0; k < 2; k++) begin
          s_p[k] += pw[k];
          s_e[k] += ew[k];
          s_l[k] += lw[k];
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (j < seg_len / 2) h1[k] += pw[k];
        else if ((seg_len % 2 == 1) && j == seg_len / 2) h1[k] += hw[k];
      end
      segment_end = (j == seg_len - 1);
      if (segment_end) begin
        real a1[2], a2[2];
        for (int k = 0; k < 2; k++) begin
          a1[k] = h1[k];
          a2[k] = (wipe ? b_p[k] : s_p[k]) - h1[k];
          h1[k] = 0.0;
        end
        x_sum += a1[0] * a2[1] - a1[1] * a2[0];
        d_sum += a1[0] * a2[0] + a1[1] * a2[1];

        // The loop engine rounds each half to 2^-(6 + log2 of the segment), which moves the
        // angle by up to half an LSB over the half's magnitude
        begin
          real unit = real'(1 << (6 + clog2(seg_len)));
          real m1 = $sqrt(a1[0] * a1[0] + a1[1] * a1[1]) / unit;
          real m2 = $sqrt(a2[0] * a2[0] + a2[1] * a2[1]) / unit;
          real spread = ((m1 > 0.5) ? 0.71 / m1 : 1.0) + ((m2 > 0.5) ? 0.71 / m2 : 1.0);
          if (spread / TwoPi > nu_spread) nu_spread = spread / TwoPi;
        end
      end
      if (wipe && q == prm.period - 1) begin
        real s = (b_p[0] < 0.0) ? -1.0 : 1.0;
        for (int k = 0; k < 2; k++) begin
          s_p[k] += s * b_p[k];
          s_e[k] += s * b_e[k];
          s_l[k] += s * b_l[k];
          b_p[k] = 0.0; b_e[k] = 0.0; b_l[k] = 0.0;
        end
      end
      count++;
      if (count < active.t) return 0;

      // Discriminators
      begin
        real mag_e = $sqrt(s_e[0] * s_e[0] + s_e[1] * s_e[1]);
        real mag_l = $sqrt(s_l[0] * s_l[0] + s_l[1] * s_l[1]);
        theta_prev = theta;
        theta = phase_cycles(s_p[0], s_p[1]);
        nu = angle_cycles(x_sum, d_sum);
        nu_rounding = nu_spread;
        delta = (mag_e + mag_l > 0.0) ? (mag_e - mag_l) / (mag_e + mag_l) : 0.0;
      end
      intervals++;
      detectors(s_p[0], s_p[1], active.t);
      if (claimed) claim_intervals++;

      // Estimator on the set that ran the interval
      begin
        real f_minus = f + r * real'(ep.index - n0);
        real th = (active.pll_states > 0) ? theta : 0.0;
        real nu_used = (active.fll_states > 0) ? nu : 0.0;
        real delta_f = ((active.pll_states >= 2) ? active.g.gf * th : 0.0)
                       + ((active.fll_states >= 1) ? active.g.hf * nu_used : 0.0);
        real eps;
        real step = 0.0;

        // The interval's own step reaches the loop engine after this update reads it
        if (step_waiting != 0 && active.valid && !active.open_loop) begin
          step = real'(step_waiting) * half_cycle_step(ep.index - n0);
          step_waiting = 0;
          steps_taken++;
        end
        step_taken = step;
        step_new = step_asked;
        if (step_asked != 0) begin
          step_waiting = step_asked;
          steps_asked++;
        end
        step_asked = 0;
        f = f_minus + delta_f + step;
        r += ((active.pll_states >= 3) ? active.g.gr * th : 0.0)
             + ((active.fll_states >= 2) ? active.g.hr * nu_used : 0.0);
        w += active.g.di * delta / 2.0;
        eps = th + real'(UpdateDelay) * (delta_f - p);
        p = (active.pll_states > 0) ? active.g.gc * eps : 0.0;
        n0 = ep.index;
        carr_freq = f + p;
        carr_rate = r;
        code_freq = w + active.g.dp * delta / 2.0;
      end
      fll_running = (active.pll_states == 0 && active.fll_states > 0 && active.settle > 0.0);
      if (fixed) begin
        clear_sums();
        return 1;
      end
      step_mode(real'(active.t) * prm.epoch_s);
      clear_sums();

      // Once synchronized, a new set starts only after the last epoch of a period, and the
      // active set runs on until then
      begin
        ad_set_t next = next_set();
        if (!synced() || period_phase(ep.epoch + 1) == 0) active = next;
        if (mode == AdAdaptive && active.pll_states > 0 && active.t > 1 && t_raised < 0.0)
          t_raised = time_s;
        if (active.ti > max_t) max_t = active.ti;
      end
      return 1;
    endfunction

    // Fixed set for checks against the floating-point loop: no mode machine
    bit fixed = 0;
    bit waiting = 0;
    function void load_fixed(int t, gain_values_t g, int pll_states, int fll_states, real spacing);
      active = '{default: 0};
      active.valid = 1;
      active.t = t;
      active.ti = real'(t) * prm.epoch_s;
      active.pll_states = pll_states;
      active.fll_states = fll_states;
      active.fll_spacing = spacing;
      active.g = g;
      fixed = 1;
      waiting = 1;
    endfunction

    // A host CmdSecCorrect of the tracked component
    function void host_sec_correct();
      if (prm.sec_code) host_pending = 1;
    endfunction

    // Syncs given, as by the host
    function void give_sync(int phase_or_offset);
      if (prm.sec_code) begin
        sec_sync = 1;
        sec_offset = phase_or_offset;
        sec_slips_left = 0;
        sec_settle_wait = 0;
        restart_watch();
      end else begin
        bit_sync = 1;
        bit_phase = phase_or_offset;
      end
    endfunction

    // Entry set at one T: the widest passing BN, or with check clear the widest in the clamps
    function ad_set_t entry_at(int t, bit check);
      ad_set_t set = '{default: 0};
      real ti = real'(t) * prm.epoch_s;
      real predicted;
      set.t = t;
      set.ti = ti;
      set.pll_states = prm.entry_order;
      set.kalman = prm.entry_kalman;
      if (prm.entry_kalman) begin
        real qa = qa_now(ti);
        if (qa < prm.entry_qa) qa = prm.entry_qa;
        set.pll_bn = kalman_bn(prm.entry_order, ti, qa);
        set.valid = !check || holds(ti, set.pll_bn, prm.entry_order, predicted);
      end else begin
        real bn = prm.bn_max;
        if (bn > prm.bnt_max / ti) bn = prm.bnt_max / ti;
        set.pll_bn = bn;
        set.valid = !check;
        while (check && bn >= prm.bn_min && bn * ti >= prm.bnt_min) begin
          predicted = pll_error_deg(prm, cn0, ti, bn, prm.entry_order);
          if (predicted <= prm.hold_limit_deg - prm.hold_margin_deg) begin
            set.valid = 1;
            set.pll_bn = bn;
            break;
          end
          bn *= 0.917;
        end
      end
      set.predicted_deg = pll_error_deg(prm, cn0, ti, set.pll_bn, prm.entry_order);
      entry_gains = 1;
      add_assist(set, entry_assist_states(set.t));
      set.settle = settle_of(set.kalman ? 2 : set.pll_states, set.pll_bn);
      gains_of(set);
      entry_gains = 0;
      return set;
    endfunction
  endclass

endpackage
