// Hold test, entry search, FLL test and assist test of the tracking reference model
// (trk_adaptive_pkg), set up from the gain unit's register values
package gain_ref_pkg;

  import trk_adaptive_pkg::*;

  typedef struct {
    int kind;
    int band;
    int epoch_ms;
    int period;
    bit pilot;
    bit synced;
    int cn0_code;
    real jerk;
    int osc;
    int order;
    real start_bn;
    real margin;
    real floor2;
    real floor3;
    real fll_fraction;
    real fll_cap;
    real fll_min;
    real assist_fraction;
    real assist_cap;
    real force_cap;
    real h0[2];
    real hm2[2];
  } ref_setup_t;

  typedef struct {
    bit valid;
    int t;
    real bn;
  } ref_entry_t;

  // Register values at reset
  function automatic ref_setup_t reset_setup();
    ref_setup_t s;
    s.kind = 0;
    s.band = 0;
    s.epoch_ms = 1;
    s.period = 20;
    s.pilot = 0;
    s.synced = 0;
    s.cn0_code = 0;
    s.jerk = 0.0;
    s.osc = 0;
    s.order = 2;
    s.start_bn = 50.0;
    s.margin = 40.0 / 16.0;
    s.floor2 = 2.0;
    s.floor3 = 2.0;
    s.fll_fraction = 77.0 / 256.0;
    s.fll_cap = 15.0;
    s.fll_min = 0.5;
    s.assist_fraction = 38.0 / 256.0;
    s.assist_cap = 2.0;
    s.force_cap = 5.0;
    s.h0 = '{real'(16'h971E) * 2.0 ** -85, real'(16'h971E) * 2.0 ** -79};
    s.hm2 = '{real'(16'hBCE5) * 2.0 ** -81, real'(16'hCFEF) * 2.0 ** -90};
    return s;
  endfunction

  // A model channel with the setup's signal, registers and C/N0. The limit and the floors
  // are scaled by (1 + slack) and (1 - slack), so a slack of +-2^-10 gives the outcomes
  // that the unit's accuracy allows near a boundary.
  function automatic trk_adaptive_chan make_chan(ref_setup_t s, real slack);
    ad_params_t prm = default_params(s.kind);
    trk_adaptive_chan ch;
    prm.epoch_s = real'(s.epoch_ms) * 1.0e-3;
    prm.period = s.period;
    prm.pilot = s.pilot;
    prm.sec_code = 0;
    prm.lambda = (s.band == 1) ? 0.254828049 : 0.190293673;
    prm.carrier_hz = (s.band == 1) ? 1176.45e6 : 1575.42e6;
    prm.jerk = s.jerk;
    prm.osc = s.osc;
    prm.h0 = s.h0[s.osc];
    prm.h_minus2 = s.hm2[s.osc];
    prm.hold_margin_deg = 0.0;
    prm.hold_limit_deg = (15.0 - s.margin) * (1.0 + slack);
    // The unit tests a one-state PLL as a two-state one, with the floor F2
    prm.cn0t_floor[1] = s.floor2 * (1.0 - slack);
    prm.cn0t_floor[2] = s.floor2 * (1.0 - slack);
    prm.cn0t_floor[3] = s.floor3 * (1.0 - slack);
    prm.bn_max = s.start_bn;
    prm.entry_order = s.order;
    prm.entry_kalman = 0;
    prm.fll_fraction = s.fll_fraction * (1.0 + slack);
    prm.fll_sigma_max = s.fll_cap * (1.0 + slack);
    prm.fll_bw_min = s.fll_min;
    prm.assist_fraction = s.assist_fraction * (1.0 + slack);
    prm.assist_sigma_max = s.assist_cap * (1.0 + slack);
    ch = new(prm);
    ch.cn0 = real'(s.cn0_code) / 16.0;
    ch.cn0_valid = (s.cn0_code != 0);
    ch.bit_sync = s.synced;
    ch.sec_sync = s.synced;
    return ch;
  endfunction

  function automatic ref_entry_t entry(ref_setup_t s, real slack);
    trk_adaptive_chan ch = make_chan(s, slack);
    ad_set_t set = ch.entry_search();
    ref_entry_t e;
    e.valid = set.valid;
    e.t = set.valid ? set.t : 0;
    e.bn = set.valid ? set.pll_bn : 0.0;
    return e;
  endfunction

  // Hold test of a PLL of the setup's order at ti and bn
  function automatic bit holds(ref_setup_t s, real slack, real ti, real bn);
    trk_adaptive_chan ch = make_chan(s, slack);
    real predicted;
    return ch.holds(ti, bn, s.order, predicted);
  endfunction

  // Widest FLL bandwidth up to bw that passes the FLL test on halves th. A limit_th above
  // zero takes the limit min(af / (12 Th), sf) at that spacing instead of th, while Ef stays
  // on th.
  function automatic real fll_widest(ref_setup_t s, real slack, real bw, real th, int states,
                                     real limit_th = 0.0);
    trk_adaptive_chan ch = make_chan(s, slack);
    return ch.fll_widest(bw, th, states, 0.0, limit_th);
  endfunction

  typedef struct {
    int t;
    real spacing;
    real bw;
  } ref_fll_t;

  // Pull-in set of the model (fll_set_at on the pull-in half): T, FLL half spacing and
  // the bandwidth after the FLL test. The model's pull-in half of 10 ms is the reset of
  // GAIN_FALLBACK_HALF, and half_ms carries the register's value in its place. bandwidths[0]
  // is unused, because the unit runs no pull-in loop before the first C/N0.
  function automatic ref_fll_t pullin_set(ref_setup_t s, real slack, int half_ms, real bandwidths[8],
                                          int states);
    trk_adaptive_chan ch = make_chan(s, slack);
    ad_set_t set;
    ref_fll_t r;
    ch.prm.pullin_half_s = real'(half_ms) * 1.0e-3;
    ch.prm.pullin_bw = bandwidths;
    ch.prm.pullin_fll = states;
    ch.prm.pullin_before_valid = 0;
    set = ch.fll_set_at(0, ch.prm.pullin_half_s);
    r.t = set.t;
    r.spacing = set.fll_spacing;
    r.bw = set.fll_bw;
    return r;
  endfunction

  // Pull-in set after the half search: the first half of half_min, 2 half_min, ... below
  // half_max whose bandwidth after the FLL test, on its own spacing, is above zero and at
  // least need, else the set at half_max. No search runs without a C/N0.
  function automatic ref_fll_t pullin_search(ref_setup_t s, real slack, int half_min, int half_max,
                                             real need, real bandwidths[8], int states);
    if (s.cn0_code != 0 && half_min > 0 && half_min < half_max) begin
      for (int half = half_min; half < half_max; half *= 2) begin
        ref_fll_t r = pullin_set(s, slack, half, bandwidths, states);
        if (r.bw > 0.0 && r.bw >= need) return r;
      end
    end
    return pullin_set(s, slack, half_max, bandwidths, states);
  endfunction

  // Assist test of a bandwidth bw on halves th
  function automatic bit assist_passes(ref_setup_t s, real slack, real bw, real th, int states);
    trk_adaptive_chan ch = make_chan(s, slack);
    ad_params_t prm = ch.prm;
    real limit = prm.assist_fraction / (12.0 * th);
    if (limit > prm.assist_sigma_max) limit = prm.assist_sigma_max;
    return fll_error_hz(prm, real'(s.cn0_code) / 16.0, th, bw, states) <= limit;
  endfunction

endpackage
