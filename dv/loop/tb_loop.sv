// Directed tests of the loop engine inside lgn_tracking, against a model of
// the loop engine section: throughput, generation drops and the T rule.
`timescale 1ns / 1ps

module tb_loop;

  import lgn_pkg::*;
  import lgn_track_pkg::*;

  localparam int N = 64;
  localparam int MaxLatency = 300;
  localparam longint Watchdog = 200000;
  localparam real SampleRate = 48.0e6;
  localparam real Ts = 1.0 / SampleRate;

  typedef logic signed [127:0] wide_t;

  // Gain set as the host programs it, gains in order Gc Gf Gr Hf Hr Dp Di
  typedef struct {
    int t;
    int mode;
    int pll;
    int fll;
    bit enable;
    int mant[7];
    int expo[7];
  } set_t;

  typedef struct {
    bit pilot;
    int mode;
    bit bit_sync;
    int pb;
    int bp;
  } tcfg_t;

  typedef struct {
    longint i;
    longint q;
  } cx_t;

  typedef struct {
    int chan;
    int gen;
    longint t_dump;
    bit optional;
    discrim_in_t in;
    sample_index_t index;
    bit aid_on;
    longint aid_freq;
    longint aid_rate;
    set_t set;
  } interval_t;

  typedef struct {
    int chan;
    int gen;
    longint t_dump;
    bit optional;
    int id;
    longint t_disc;
    nco_update_t upd;
  } expect_upd_t;

  // Update in the estimator that waits for its take of a false-lock step
  typedef struct {
    int id;
    wide_t f_sum;
    wide_t p_plus;
    longint n;
  } open_take_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dump_valid = 1'b0;
  epoch_dump_t dump = '0;
  logic dump_ready;
  logic cmd_valid = 1'b0;
  chan_cmd_t cmd = '0;
  chan_cfg_t [N-1:0] cfg = '0;
  logic update_valid;
  nco_update_t update;
  logic [N-1:0][LockStatusW-1:0] lock_status;
  reg_req_t reg_req = '0;
  reg_rsp_t reg_rsp;
  logic stale_dump, mode_change, gain_limit, lock_event;

  always #1.302 clk = ~clk;

  lgn_tracking #(
      .NumChannels(N)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .dump_valid_i    (dump_valid),
      .dump_i          (dump),
      .dump_ready_o    (dump_ready),
      .cmd_valid_i     (cmd_valid),
      .cmd_i           (cmd),
      .aid_jerk_valid_i(1'b0),
      .aid_jerk_i      ('0),
      .update_valid_o  (update_valid),
      .update_o        (update),
      .lock_status_o   (lock_status),
      .reg_req_i       (reg_req),
      .reg_rsp_o       (reg_rsp),
      .stale_dump_o    (stale_dump),
      .mode_change_o   (mode_change),
      .gain_limit_o    (gain_limit),
      .lock_event_o    (lock_event)
  );

  // Scoreboard
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  // Model state
  set_t stage;
  tcfg_t tcfg[N];
  bit m_running[N];
  int m_gen[N];
  set_t m_set[N];
  int m_count[N];
  bit m_wait[N];
  bit m_fresh[N];
  int m_epoch_next[N];
  longint m_e_next[N];
  cx_t s_p[N], s_e[N], s_l[N], b_p[N], b_e[N], b_l[N], h1[N];
  longint m_x[N], m_d[N];
  bit p_valid[N];
  int p_gen[N];
  bit p_aligned[N];
  set_t p_set[N];
  int m_events[N];
  int take_count = 0;
  int drop_count = 0;
  wide_t e_f[N], e_r[N], e_p[N], e_rw[N], e_w[N];
  longint e_n0[N];
  bit e_aid[N];
  wide_t e_aid_freq[N], e_aid_rate[N];

  typedef struct {
    int chan;
    int gen;
    bit sync;
    longint due;
  } deferred_t;

  deferred_t deferred[$];
  interval_t exp_disc[$];
  interval_t exp_est[$];
  expect_upd_t exp_upd[$];
  longint restart_cycle[N];

  // False-lock steps: the waiting step of each channel, the takes still due,
  // and the sample counts of the updates that carried a step
  bit m_step_wait[N], m_step_down[N];
  longint m_step_at[N];
  open_take_t open_takes[N][$];
  int update_id = 0;
  int steps_in = 0;
  int steps_applied = 0;
  int takes = 0;
  longint step_counts[$];
  bit m_free[N];
  bit free_running = 1'b0;
  longint seen_at[string];
  bit expect_stale = 1'b0;
  bit expect_error = 1'b0;
  bit expect_mode = 1'b0;
  int mode_changes = 0;
  int transfers = 0;
  longint last_transfer = -1;
  int max_gap = 0;
  int max_latency = 0;
  int updates_seen = 0;

  function automatic longint sat(longint value, int bits);
    longint hi = (longint'(1) <<< (bits - 1)) - 1;
    longint lo = -(longint'(1) <<< (bits - 1));
    return (value > hi) ? hi : ((value < lo) ? lo : value);
  endfunction

  function automatic wide_t wsat(wide_t value, int bits);
    wide_t hi = (wide_t'(1) <<< (bits - 1)) - 1;
    wide_t lo = -(wide_t'(1) <<< (bits - 1));
    return (value > hi) ? hi : ((value < lo) ? lo : value);
  endfunction

  function automatic wide_t wrap64(wide_t value);
    logic signed [63:0] low = value[63:0];
    return wide_t'(low);
  endfunction

  function automatic wide_t wrap48(wide_t value);
    logic signed [47:0] low = value[47:0];
    return wide_t'(low);
  endfunction

  function automatic wide_t wrap32(wide_t value);
    logic signed [31:0] low = value[31:0];
    return wide_t'(low);
  endfunction

  function automatic wide_t tau(int v, int mant, int expo, int qd);
    wide_t prod = wide_t'(v) * wide_t'(mant);
    return (prod <<< qd) >>> expo;
  endfunction

  // Half sum to 18 bits, rounded half up
  function automatic longint scale_half(longint h, int sh);
    return sat((h + (longint'(1) <<< (sh - 1))) >>> sh, 18);
  endfunction

  // Cross and dot brought below 2^30 by one rounded shift
  function automatic longint fll_norm(longint x, longint d, longint v);
    longint m = (x < 0) ? -x : x;
    longint md = (d < 0) ? -d : d;
    int bits = 0;
    int k;
    if (md > m) m = md;
    while (m > 0) begin
      bits++;
      m = m / 2;
    end
    k = (bits > 30) ? bits - 30 : 0;
    if (k == 0) return v;
    return (v + (longint'(1) <<< (k - 1))) >>> k;
  endfunction

  function automatic cx_t cx_add(cx_t a, cx_t b, int sign);
    cx_t r;
    r.i = sat(a.i + sign * b.i, 32);
    r.q = sat(a.q + sign * b.q, 32);
    return r;
  endfunction

  function automatic cx_t acc_of(cplx_acc_t acc, int sign);
    cx_t r;
    r.i = sign * longint'(acc.i);
    r.q = sign * longint'(acc.q);
    return r;
  endfunction

  // Register encoding of a gain, as the loop engine section gives it
  function automatic void encode(real g, output int mant, output int expo);
    if (g <= 0.0) begin
      mant = 0;
      expo = 0;
      return;
    end
    expo = $ceil(-$ln(g) / $ln(2.0)) - 1;
    if (expo < 0) expo = 0;
    if (expo > 63) expo = 63;
    mant = int'(g * (2.0 ** (16 + expo)) + 0.5);
    if (mant > 65535) mant = 65535;
  endfunction

  // Third-order PLL, second-order FLL and second-order DLL from bandwidths
  function automatic set_t make_set(int t_epochs, int mode, bit enable, real bn, real bw, real bd);
    set_t s;
    real ti = t_epochs * 1.0e-3;
    real tau_s = ti / 2.0;
    real w0 = bn / 0.7845;
    real wf = bw / 0.53;
    real wd = bd / 0.53;
    real kd = 0.5;
    real g[7];
    g[0] = 2.4 * w0 * Ts;
    g[1] = 1.1 * w0 * w0 * ti * Ts;
    g[2] = w0 * w0 * w0 * ti * Ts * Ts;
    g[3] = 1.414 * wf * ti * Ts / tau_s;
    g[4] = wf * wf * ti * Ts * Ts / tau_s;
    g[5] = 2.828 * wd * kd * Ts;
    g[6] = 2.0 * wd * wd * ti * kd * Ts;
    s.t = t_epochs;
    s.mode = mode;
    s.pll = 3;
    s.fll = 2;
    s.enable = enable;
    for (int k = 0; k < 7; k++) encode(g[k], s.mant[k], s.expo[k]);
    return s;
  endfunction

  function automatic set_t open_set();
    set_t s;
    s.t = 1;
    s.mode = 0;
    s.pll = 0;
    s.fll = 0;
    s.enable = 1'b0;
    for (int k = 0; k < 7; k++) begin
      s.mant[k] = 0;
      s.expo[k] = 0;
    end
    return s;
  endfunction

  function automatic int period_of(int chan, bit pilot_sync, output bit sync);
    int sec_len = int'(cfg[chan].pilot.sec_len);
    int pb = (tcfg[chan].pb == 0) ? 1 : tcfg[chan].pb;
    if (tcfg[chan].pilot) begin
      sync = (sec_len < 2) || pilot_sync;
      return (sec_len >= 2) ? sec_len : 1;
    end
    sync = tcfg[chan].bit_sync;
    return pb;
  endfunction

  function automatic void clear_sums(int c);
    s_p[c] = '{0, 0};
    s_e[c] = '{0, 0};
    s_l[c] = '{0, 0};
    b_p[c] = '{0, 0};
    b_e[c] = '{0, 0};
    b_l[c] = '{0, 0};
    h1[c]  = '{0, 0};
    m_x[c] = 0;
    m_d[c] = 0;
  endfunction

  // Pending-set decision at a boundary or a start
  function automatic void decide(int c, int gen, bit start, bit sync);
    int reason = 0;
    if (!p_valid[c]) return;
    if (p_gen[c] != gen) reason = 1;
    else if (p_set[c].mode != tcfg[c].mode) reason = 2;
    else if (p_set[c].t == 0) reason = 3;
    else if ((start || !sync) && p_set[c].t != 1) reason = 3;
    else if (!start && sync && !p_aligned[c]) reason = 3;
    p_valid[c] = 1'b0;
    if (reason == 0) begin
      if (!start && p_set[c].mode != m_set[c].mode) expect_mode = 1'b1;
      m_set[c] = p_set[c];
      m_events[c] |= 1;
      take_count++;
    end else begin
      m_events[c] |= (1 << reason);
      drop_count++;
    end
  endfunction

  // Sum part of the model for one transferred dump
  function automatic void model_dump(epoch_dump_t d, longint now);
    int c = int'(d.chan);
    comp_dump_t comp;
    int sign, pb, q, period, pe, t, seg_len, j;
    bit sync, last, wipe_on, gap, boundary;
    longint e, de;
    cx_t p, el, l, h;
    if (!m_running[c] || m_gen[c] != int'(d.gen)) begin
      expect_stale = 1'b1;
      return;
    end
    if (d.partial || m_free[c]) return;
    comp = tcfg[c].pilot ? d.pilot : d.data;
    sign = comp.sec_chip ? -1 : 1;
    p = acc_of(d.acc[tcfg[c].pilot?TapPilotP : TapDataP], sign);
    el = acc_of(d.acc[tcfg[c].pilot?TapPilotE : TapDataE], sign);
    l = acc_of(d.acc[tcfg[c].pilot?TapPilotL : TapDataL], sign);
    h = acc_of(d.acc[tcfg[c].pilot?TapPilotHalf : TapDataHalf], sign);

    // Epoch number and counts
    if (m_fresh[c]) begin
      e   = longint'(d.epoch);
      gap = 1'b0;
    end else begin
      de  = longint'((int'(d.epoch) - m_epoch_next[c]) & 16'hffff);
      gap = (de != 0);
      e   = m_e_next[c] + de;
    end
    m_fresh[c] = 1'b0;
    m_e_next[c] = e + 1;
    m_epoch_next[c] = (int'(d.epoch) + 1) & 16'hffff;
    pb = (tcfg[c].pb == 0) ? 1 : tcfg[c].pb;
    period = period_of(c, comp.sec_sync, sync);
    if (tcfg[c].pilot) q = int'(comp.sec_index);
    else q = int'((((e % pb) - tcfg[c].bp) % pb + pb) % pb);
    pe = sync ? period : 1;
    last = (pe == 1) || (q == pe - 1);

    t = m_set[c].t;
    wipe_on = !tcfg[c].pilot && tcfg[c].bit_sync && (t > pb);
    seg_len = wipe_on ? pb : t;
    j = wipe_on ? q : m_count[c];
    boundary = 1'b0;

    if (m_wait[c] || gap) begin
      clear_sums(c);
      m_count[c] = 0;
      m_wait[c]  = !last;
      boundary   = last;
    end else begin
      if (wipe_on) begin
        b_p[c] = cx_add(b_p[c], p, 1);
        b_e[c] = cx_add(b_e[c], el, 1);
        b_l[c] = cx_add(b_l[c], l, 1);
      end else begin
        s_p[c] = cx_add(s_p[c], p, 1);
        s_e[c] = cx_add(s_e[c], el, 1);
        s_l[c] = cx_add(s_l[c], l, 1);
      end
      if (j < seg_len / 2) h1[c] = cx_add(h1[c], p, 1);
      else if ((seg_len % 2 == 1) && j == seg_len / 2) h1[c] = cx_add(h1[c], h, 1);
      if (j == seg_len - 1) begin
        cx_t seg, h2;
        longint a1i, a1q, a2i, a2q;
        int sh = 6 + $clog2(seg_len);
        seg  = wipe_on ? b_p[c] : s_p[c];
        h2.i = seg.i - h1[c].i;
        h2.q = seg.q - h1[c].q;
        a1i  = scale_half(h1[c].i, sh);
        a1q  = scale_half(h1[c].q, sh);
        a2i  = scale_half(h2.i, sh);
        a2q  = scale_half(h2.q, sh);
        m_x[c] += a1i * a2q - a1q * a2i;
        m_d[c] += a1i * a2i + a1q * a2q;
        h1[c] = '{0, 0};
      end
      if (wipe_on && q == pb - 1) begin
        int b = (b_p[c].i < 0) ? -1 : 1;
        s_p[c] = cx_add(s_p[c], b_p[c], b);
        s_e[c] = cx_add(s_e[c], b_e[c], b);
        s_l[c] = cx_add(s_l[c], b_l[c], b);
        b_p[c] = '{0, 0};
        b_e[c] = '{0, 0};
        b_l[c] = '{0, 0};
      end
      m_count[c]++;
      if (m_count[c] == t) begin
        interval_t iv;
        iv.chan = c;
        iv.gen = m_gen[c];
        iv.t_dump = now;
        iv.optional = 1'b0;
        iv.in = '{
            tag: DiscrimTagW'((m_gen[c] << 6) | c),
            ip: DiscrimInW'(s_p[c].i),
            qp: DiscrimInW'(s_p[c].q),
            cross_sum: DiscrimInW'(fll_norm(m_x[c], m_d[c], m_x[c])),
            dot_sum: DiscrimInW'(fll_norm(m_x[c], m_d[c], m_d[c])),
            ei: DiscrimInW'(s_e[c].i),
            eq: DiscrimInW'(s_e[c].q),
            li: DiscrimInW'(s_l[c].i),
            lq: DiscrimInW'(s_l[c].q)
        };
        iv.index = d.index;
        iv.aid_on = d.aid_on;
        iv.aid_freq = longint'(d.aid_freq);
        iv.aid_rate = longint'(d.aid_rate);
        iv.set = m_set[c];
        exp_disc.push_back(iv);
        clear_sums(c);
        m_count[c] = 0;
        boundary   = last;
      end
    end
    // The engine decides two cycles after the dump entered, with the generation seen then
    if (boundary) deferred.push_back('{chan: c, gen: m_gen[c], sync: sync, due: now + 2});
  endfunction

  // Estimator part of the model for one discriminator result
  function automatic void model_estimate(interval_t iv, discrim_out_t r);
    int   c = iv.chan;
    set_t s = iv.set;
    wide_t n, f_minus, delta, f_plus, r_plus, w_plus, eps, p_plus, tf, tr, uf, ur, dp, di;
    wide_t carr, code, rate_word;
    int theta, ps;
    expect_upd_t x;
    if (!m_running[c] || m_gen[c] != iv.gen) return;
    n = wide_t'((iv.index[31:0] - e_n0[c][31:0]) & 32'hffffffff);
    if (n > 24'hffffff) n = 24'hffffff;
    // Aiding rebase: on uses this dump's terms and propagates at the old rate word, off uses
    // the previous interval's terms and propagates at the rebased word
    rate_word = e_rw[c];
    if (iv.aid_on && !e_aid[c]) begin
      e_f[c] = wrap64(e_f[c] - (wide_t'(iv.aid_freq) <<< 16));
      e_r[c] = wrap48(e_r[c] - (wide_t'(iv.aid_rate) <<< 16));
      rate_word = wrap32(e_rw[c] - wide_t'(iv.aid_rate));
    end else if (!iv.aid_on && e_aid[c]) begin
      e_f[c] = wrap64(e_f[c] + (e_aid_freq[c] <<< 16));
      e_r[c] = wrap48(e_r[c] + (e_aid_rate[c] <<< 16));
      e_rw[c] = wrap32(e_rw[c] + e_aid_rate[c]);
      rate_word = e_rw[c];
    end
    e_aid[c] = iv.aid_on;
    e_aid_freq[c] = wide_t'(iv.aid_freq);
    e_aid_rate[c] = wide_t'(iv.aid_rate);
    f_minus = wsat(e_f[c] + ((e_rw[c] * n) <<< 6), 64);
    e_rw[c] = rate_word;
    e_n0[c] = longint'(iv.index[31:0]);
    if (!s.enable) begin
      e_f[c] = f_minus;
      return;
    end
    theta = (s.mode == 1) ? int'(r.phase) : 0;
    ps = (s.pll == 0) ? 1 : s.pll;
    tf = (s.mode == 1 && ps >= 2) ? tau(theta, s.mant[1], s.expo[1], 32) : 0;
    tr = (s.mode == 1 && ps == 3) ? tau(theta, s.mant[2], s.expo[2], 42) : 0;
    uf = (s.fll >= 1) ? tau(int'(r.freq), s.mant[3], s.expo[3], 32) : 0;
    ur = (s.fll == 2) ? tau(int'(r.freq), s.mant[4], s.expo[4], 42) : 0;
    dp = tau(int'(r.code), s.mant[5], s.expo[5], 32);
    di = tau(int'(r.code), s.mant[6], s.expo[6], 32);
    delta = tf + uf;
    f_plus = wsat(f_minus + delta, 64);
    r_plus = wsat(e_r[c] + tr + ur, 48);
    w_plus = wsat(e_w[c] + di, 64);
    eps = wsat(wide_t'(theta) + ((wide_t'(80) * (delta - e_p[c])) >>> 48), 16);
    p_plus = (s.mode == 1) ? wsat(tau(int'(eps), s.mant[0], s.expo[0], 32), 48) : 0;
    carr = wsat((f_plus + p_plus) >>> 16, 48);
    code = (w_plus + dp) >>> 16;
    if (code < 0) code = 0;
    if (code > ((wide_t'(1) <<< 48) - 1)) code = (wide_t'(1) <<< 48) - 1;
    e_f[c] = f_plus;
    e_r[c] = r_plus;
    e_p[c] = p_plus;
    e_rw[c] = wsat(r_plus >>> 16, 32);
    e_w[c] = w_plus;
    x.chan = c;
    x.gen = iv.gen;
    x.t_dump = iv.t_dump;
    x.optional = 1'b0;
    x.id = update_id++;
    x.t_disc = cycle;
    open_takes[c].delete();
    open_takes[c].push_back('{id: x.id, f_sum: f_minus + delta, p_plus: p_plus, n: longint'(n)});
    x.upd = '{
        chan: chan_t'(c),
        gen: gen_t'(iv.gen),
        apply_index: iv.index + 80,
        carr_freq: carr[CarrFreqW-1:0],
        carr_rate: e_rw[c][CarrRateW-1:0],
        code_freq: code[CodeFreqW-1:0],
        aid_on: iv.aid_on,
        data_corr: '0,
        pilot_corr: '0
    };
    exp_upd.push_back(x);
  endfunction

  // Half a cycle over n samples as the interval update gives it, in 2^-64
  // cycle/sample: a seed from the eight bits below the leading one of n and
  // one Newton step
  function automatic wide_t step_size(longint n);
    int l = 0;
    longint m, i, x0, e, r;
    if (n <= 0) return 0;
    while ((n >> (l + 1)) != 0) l++;
    m = n << (23 - l);
    i = (m >> 15) - 256;
    x0 = (64'd4194304 + (513 + 2 * i)) / (2 * (513 + 2 * i));
    e = ((64'd1 << 25) - ((m * x0) >> 11)) & ((64'd1 << 25) - 1);
    r = ((x0 * e) >> 12) & ((64'd1 << 24) - 1);
    return wide_t'(r) <<< (39 - l);
  endfunction

  // Take of the waiting step by the channel's update in the estimator, which
  // moves the frequency state and the update's carrier word by S
  task automatic model_take(int c);
    open_take_t t;
    wide_t step, f_plus, carr;
    if (open_takes[c].size() == 0) begin
      check(1'b0, $sformatf("step take of channel %0d without a closed loop update in the estimator", c));
      return;
    end
    t = open_takes[c].pop_front();
    takes++;
    if (!m_step_wait[c]) return;
    step = step_size(t.n);
    if (m_step_down[c]) step = -step;
    f_plus = wsat(t.f_sum + step, 64);
    carr = wsat((f_plus + t.p_plus) >>> 16, 48);
    e_f[c] = f_plus;
    foreach (exp_upd[k]) if (exp_upd[k].id == t.id) exp_upd[k].upd.carr_freq = carr[CarrFreqW-1:0];
    m_step_wait[c] = 1'b0;
    steps_applied++;
    step_counts.push_back(t.n);
  endtask

  // A step waits when its channel runs in its generation in adaptive
  // operation and no start or stop of the channel comes in the same cycle. A
  // later step replaces it.
  logic [N-1:0] step_adaptive = '0;

  function automatic void model_step(freq_step_t st);
    int  c = int'(st.chan);
    bit ended = cmd_valid && (cmd.op == CmdStart || cmd.op == CmdStop) && int'(cmd.chan) == c;
    if (!m_running[c] || m_gen[c] != int'(st.gen) || !step_adaptive[c] || ended) return;
    m_step_wait[c] = 1'b1;
    m_step_down[c] = st.down;
    m_step_at[c] = cycle;
    steps_in++;
  endfunction

  // Start and stop in the model
  function automatic void model_cmd(chan_cmd_t k, longint now);
    int c = int'(k.chan);
    m_gen[c] = int'(k.gen);
    restart_cycle[c] = now;
    foreach (exp_disc[i]) if (exp_disc[i].chan == c) exp_disc[i].optional = 1'b1;
    foreach (exp_upd[i]) if (exp_upd[i].chan == c) exp_upd[i].optional = 1'b1;
    open_takes[c].delete();
    m_step_wait[c] = 1'b0;
    if (k.op == CmdStop) begin
      m_running[c] = 1'b0;
      return;
    end
    m_running[c] = 1'b1;
    m_count[c] = 0;
    m_wait[c] = 1'b0;
    m_fresh[c] = 1'b1;
    m_epoch_next[c] = 0;
    m_e_next[c] = 0;
    clear_sums(c);
    m_set[c] = open_set();
    decide(c, m_gen[c], 1'b1, 1'b0);
    e_f[c]   = wide_t'(k.carr_freq) <<< 16;
    e_r[c]   = wide_t'(k.carr_rate) <<< 16;
    e_p[c]   = 0;
    e_rw[c]  = wide_t'(k.carr_rate);
    e_w[c]   = wide_t'({16'd0, k.code_freq}) <<< 16;
    e_n0[c]  = longint'(k.start_index[31:0] - 32'd80);
    e_aid[c] = 1'b0;
    e_aid_freq[c] = 0;
    e_aid_rate[c] = 0;
  endfunction

  // Register writes in the model, applied when the DUT answers
  function automatic void model_reg_write(logic [RegAddrW-1:0] addr, logic [31:0] data);
    int c = int'(addr[13:8]);
    if (addr[19:12] == 8'h04) begin
      case (addr[11:0])
        12'h000: begin
          stage.t = int'(data[7:0]);
          stage.mode = int'(data[9:8]);
          stage.pll = int'(data[13:12]);
          stage.fll = int'(data[17:16]);
          stage.enable = data[24];
        end
        12'h020: take_count = 0;
        12'h024: drop_count = 0;
        default: begin
          int k = int'(addr[4:2]) - 1;
          stage.mant[k] = int'(data[15:0]);
          stage.expo[k] = int'(data[21:16]);
        end
      endcase
    end else if (addr[7:0] == 8'h00) begin
      tcfg[c].pilot = data[0];
      tcfg[c].mode = int'(data[5:4]);
      tcfg[c].bit_sync = data[8];
      tcfg[c].pb = int'(data[20:16]);
      tcfg[c].bp = int'(data[28:24]);
    end else if (addr[7:0] == 8'h04) begin
      bit sync;
      int per = period_of(c, 1'b1, sync);
      p_valid[c] = 1'b1;
      p_gen[c] = int'(data[3:0]);
      p_set[c] = stage;
      p_aligned[c] = (stage.t != 0) && ((per % stage.t == 0) || (stage.t % per == 0));
    end else if (addr[7:0] == 8'h0C) begin
      m_events[c] &= ~int'(data[3:0]);
    end
  endfunction

  // Generation of an item at the lock or gain interface, in the cycle it
  // arrives. The loop engine's own items must also not meet a start or stop
  // of their channel in that cycle.
  task automatic check_generation(bit valid, chan_t chan, gen_t gen, bit strict, string what);
    int  c = int'(chan);
    bit ended = cmd_valid && (cmd.op == CmdStart || cmd.op == CmdStop) && int'(cmd.chan) == c;
    if (!valid) return;
    check(c < N && m_running[c] && m_gen[c] == int'(gen) && !(strict && ended), $sformatf(
          "%s of channel %0d generation %0d (channel generation %0d, running %0b, command %0b)",
          what, c, gen, m_gen[c], m_running[c], ended));
    seen_at[$sformatf("%s %0d", what, c)] = cycle;
  endtask

  task automatic check_generations();
    check_generation(dut.epoch_valid, dut.epoch_obs.chan, dut.epoch_obs.gen, 1'b1,
                     "epoch observation");
    check_generation(dut.itv_valid, dut.itv_obs.chan, dut.itv_obs.gen, 1'b1,
                     "interval observation");
    check_generation(update_valid, update.chan, update.gen, 1'b1, "update");
    check_generation(dut.gain_status_valid, dut.gain_status.chan, dut.gain_status.gen, 1'b0,
                     "gain status");
  endtask

  // Monitor: everything is sampled at the rising edge
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // Stale pulse one cycle after the transfer
      check(stale_dump == expect_stale, "stale dump pulse");
      expect_stale = 1'b0;
      if (!free_running) check(mode_change == expect_mode, "mode change pulse");
      if (mode_change) mode_changes++;
      expect_mode = 1'b0;

      while (deferred.size() > 0 && deferred[0].due <= cycle) begin
        deferred_t item;
        item = deferred.pop_front();
        if (m_running[item.chan] && m_gen[item.chan] == item.gen)
          decide(item.chan, item.gen, 1'b0, item.sync);
      end

      if (reg_req.valid && reg_rsp.ready) begin
        check(reg_rsp.error == expect_error, $sformatf(
              "register access 0x%05x error %0b", reg_req.addr, reg_rsp.error));
        if (reg_req.write && !reg_rsp.error) model_reg_write(reg_req.addr, reg_req.wdata);
      end

      if (dump_valid && dump_ready) begin
        transfers++;
        if (last_transfer >= 0 && cycle - last_transfer > max_gap)
          max_gap = int'(cycle - last_transfer);
        last_transfer = cycle;
        model_dump(dump, cycle);
      end

      if (dut.u_engine.sum_valid && !m_free[int'(dut.u_engine.sum_interval.chan)]) begin
        discrim_in_t got;
        bit matched;
        got = dut.u_engine.sum_out;
        matched = 1'b0;
        while (exp_disc.size() > 0 && !matched) begin
          interval_t iv;
          iv = exp_disc.pop_front();
          if (iv.in == got) begin
            matched = 1'b1;
            exp_est.push_back(iv);
          end else if (!iv.optional) begin
            check(1'b0, $sformatf(
                  "discriminator input of channel %0d: got %p expected %p", iv.chan, got, iv.in));
            matched = 1'b1;
          end
        end
        check(matched, "discriminator input was expected");
      end

      if (dut.u_engine.disc_valid && !m_free[int'(dut.u_engine.side_head.chan)]) begin
        if (exp_est.size() == 0) begin
          check(1'b0, "discriminator result without an interval");
        end else begin
          interval_t iv;
          iv = exp_est.pop_front();
          check(dut.u_engine.disc_out.tag == iv.in.tag, "discriminator tag");
          model_estimate(iv, dut.u_engine.disc_out);
        end
      end

      if (update_valid && !m_free[int'(update.chan)]) begin
        bit matched;
        matched = 1'b0;
        updates_seen++;
        while (exp_upd.size() > 0 && !matched) begin
          expect_upd_t x;
          x = exp_upd.pop_front();
          if (x.upd == update) begin
            matched = 1'b1;
            check(!(m_step_wait[x.chan] && m_step_at[x.chan] < x.t_disc), $sformatf(
                  "update of channel %0d left without the step that waited before its estimate", x.chan));
            check(!x.optional, $sformatf("update of channel %0d after the command that ended its generation",
                                         x.chan));
            if (cycle - x.t_dump > max_latency) max_latency = int'(cycle - x.t_dump);
            check(cycle - x.t_dump <= MaxLatency, $sformatf("update latency %0d", cycle - x.t_dump
                  ));
          end else if (!x.optional) begin
            check(1'b0, $sformatf("update of channel %0d: got %p expected %p", x.chan, update, x.upd
                  ));
            matched = 1'b1;
          end
        end
        check(matched, "update was expected");
      end

      // A take reads the step as it stood before this cycle's arrival
      if (dut.step_take && !m_free[int'(dut.step_chan)]) model_take(int'(dut.step_chan));
      if (dut.step_valid && !m_free[int'(dut.step_event.chan)]) model_step(dut.step_event);

      check_generations();
      if (cmd_valid) model_cmd(cmd, cycle);
    end
  end

  // Dump driver
  epoch_dump_t dump_queue[$];
  bit taken = 1'b0;

  always @(posedge clk) if (dump_valid && dump_ready) taken <= 1'b1;

  always @(negedge clk) begin
    if (taken) begin
      dump_valid = 1'b0;
      taken = 1'b0;
    end
    if (!dump_valid && dump_queue.size() > 0) begin
      dump = dump_queue.pop_front();
      dump_valid = 1'b1;
    end
  end

  task automatic wait_dumps_taken();
    while (dump_queue.size() > 0 || dump_valid) @(posedge clk);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Register access
  task automatic reg_access(bit write, logic [RegAddrW-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    do @(posedge clk); while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    @(negedge clk);
    reg_req = '0;
  endtask

  task automatic reg_write(logic [RegAddrW-1:0] addr, logic [31:0] wdata);
    logic [31:0] unused;
    reg_access(1'b1, addr, wdata, unused);
  endtask

  task automatic reg_read(logic [RegAddrW-1:0] addr, output logic [31:0] rdata);
    reg_access(1'b0, addr, '0, rdata);
  endtask

  function automatic logic [RegAddrW-1:0] chan_reg(int c, int offset);
    return RegAddrW'(32'h20000 + 32'h100 * c + offset);
  endfunction

  task automatic stage_set(set_t s);
    reg_write(20'h04000, {
              7'd0, s.enable, 6'd0, 2'(s.fll), 2'd0, 2'(s.pll), 2'd0, 2'(s.mode), 8'(s.t)});
    for (int k = 0; k < 7; k++)
      reg_write(RegAddrW'(20'h04004 + 4 * k), {10'd0, 6'(s.expo[k]), 16'(s.mant[k])});
  endtask

  task automatic load_set(int c, set_t s, int gen);
    stage_set(s);
    reg_write(chan_reg(c, 4), 32'(gen));
  endtask

  task automatic set_tcfg(int c, bit pilot, int mode, bit bit_sync, int pb, int bp);
    reg_write(chan_reg(c, 0), {
              3'd0, 5'(bp), 3'd0, 5'(pb), 7'd0, bit_sync, 2'd0, 2'(mode), 3'd0, pilot});
  endtask

  task automatic check_events(int c);
    logic [31:0] value;
    reg_read(chan_reg(c, 12), value);
    check(int'(value) == m_events[c], $sformatf(
          "GAIN_EVENTS of channel %0d: %0h expected %0h", c, value, m_events[c]));
    reg_write(chan_reg(c, 12), 32'hf);
  endtask

  // Configuration fields that a start carries to tracking
  function automatic track_start_t start_fields(int c);
    return
    '{band: cfg[c].band, data_on: 1'b1, pilot_on: cfg[c].pilot.sec_len != '0,
      data_sec_len: cfg[c].data.sec_len, pilot_sec_len: cfg[c].pilot.sec_len}
    ;
  endfunction

  task automatic send_cmd(chan_op_e op, int c, int gen, longint start_index, longint carr_freq,
                          int carr_rate, longint code_freq);
    @(negedge clk);
    cmd = '0;
    cmd.op = op;
    cmd.chan = chan_t'(c);
    cmd.gen = gen_t'(gen);
    cmd.start_index = sample_index_t'(start_index);
    cmd.carr_freq = CarrFreqW'(carr_freq);
    cmd.carr_rate = CarrRateW'(carr_rate);
    cmd.code_freq = CodeFreqW'(code_freq);
    cmd.track = start_fields(c);
    cmd_valid = 1'b1;
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  function automatic epoch_dump_t make_dump(int c, int gen, longint index, int epoch, bit partial,
                                            int amp);
    epoch_dump_t d = '0;
    d.chan = chan_t'(c);
    d.gen = gen_t'(gen);
    d.index = sample_index_t'(index);
    d.epoch = EpochW'(epoch);
    d.partial = partial;
    d.data.sec_chip = $urandom_range(0, 1);
    d.pilot.sec_chip = $urandom_range(0, 1);
    for (int k = 0; k < NumTaps; k++) begin
      d.acc[k].i = AccW'($signed($urandom_range(0, 2 * amp)) - amp);
      d.acc[k].q = AccW'($signed($urandom_range(0, 2 * amp)) - amp);
    end
    // A mostly coherent prompt, so the wipe-off signs matter
    d.acc[TapDataP].i = AccW'((epoch % 3 == 0 ? -1 : 1) * (amp + 1000));
    return d;
  endfunction

  // Test: 64 dumps back to back, one per four cycles, three rounds
  task automatic test_throughput();
    for (int c = 0; c < N; c++) begin
      set_tcfg(c, 1'b0, 1, 1'b0, 20, 0);
      load_set(c, make_set(1, 1, 1'b1, 18.0, 10.0, 1.0), 1);
      send_cmd(CmdStart, c, 1, 1000 + c, longint'($urandom) * 1024, int'($urandom_range(0, 2000
               )) - 1000, 48'h0057_4000_0000 + longint'($urandom));
    end
    idle(20);
    for (int round = 0; round < 3; round++) begin
      longint t0;
      t0 = cycle;
      last_transfer = -1;
      for (int c = 0; c < N; c++) begin
        dump_queue.push_back(make_dump(c, 1, 48000 * (round + 1) + c, round, 1'b0, 4_000_000));
      end
      wait_dumps_taken();
      check(cycle - t0 <= 4 * N + 8, $sformatf("64 dumps took %0d cycles", cycle - t0));
      idle(MaxLatency + 20);
    end
    check(max_gap == 4, $sformatf("transfers every four cycles (largest gap %0d)", max_gap));
    check(updates_seen == 3 * N, $sformatf("updates seen %0d", updates_seen));
  endtask

  // Test: restart timed against an interval in flight, at every cycle
  task automatic test_restart();
    int c = 5;
    int gen = 1;
    longint index = 10000;
    int epoch = 0;
    set_tcfg(c, 1'b0, 1, 1'b0, 20, 0);
    load_set(c, make_set(1, 1, 1'b1, 18.0, 10.0, 1.0), gen);
    send_cmd(CmdStart, c, gen, index, 48'h1000_0000, 0, 48'h0057_4000_0000);
    for (int offset = 0; offset < 80; offset++) begin
      int old_gen = gen;
      index += 48000;
      dump_queue.push_back(make_dump(c, gen, index, epoch, 1'b0, 100000));
      epoch++;
      wait_dumps_taken();
      // Restart while the interval is in flight, then the set for the new generation
      gen = (gen + 1) % 16;
      idle(offset);
      send_cmd(CmdStart, c, gen, index + 100, 48'h2000_0000 + offset, offset, 48'h0057_4000_0000);
      load_set(c, make_set(1, 1, 1'b1, 18.0, 10.0, 1.0), gen);
      idle(100);
      // A late dump of the old generation is dropped
      dump_queue.push_back(make_dump(c, old_gen, index + 200, epoch, 1'b0, 100000));
      wait_dumps_taken();
      idle(4);
      epoch = 0;
      dump_queue.push_back(make_dump(c, gen, index + 300, 65535, 1'b1, 100000));
      index += 48000;
      dump_queue.push_back(make_dump(c, gen, index, epoch, 1'b0, 100000));
      epoch++;
      index += 48000;
      dump_queue.push_back(make_dump(c, gen, index, epoch, 1'b0, 100000));
      epoch++;
      wait_dumps_taken();
      idle(MaxLatency);
    end
  endtask

  // Test: a set for the next generation loaded before a restart that meets a dump
  task automatic test_restart_set();
    int c = 40;
    int gen = 3;
    longint index = 20000;
    int epoch = 0;
    set_tcfg(c, 1'b0, 1, 1'b0, 20, 0);
    load_set(c, make_set(1, 1, 1'b1, 18.0, 10.0, 1.0), gen);
    send_cmd(CmdStart, c, gen, index, 48'h1000_0000, 0, 48'h0057_4000_0000);
    for (int offset = 0; offset < 8; offset++) begin
      int old_gen = gen;
      gen = (gen + 1) % 16;
      load_set(c, make_set(1, 1, 1'b1, 18.0, 10.0, 1.0), gen);
      index += 48000;
      // The restart lands one to eight cycles after the dump entered
      dump_queue.push_back(make_dump(c, old_gen, index, epoch, 1'b0, 100000));
      do @(posedge clk); while (!(dump_valid && dump_ready));
      repeat (offset) @(posedge clk);
      #0.2;
      cmd = '0;
      cmd.op = CmdStart;
      cmd.chan = chan_t'(c);
      cmd.gen = gen_t'(gen);
      cmd.start_index = sample_index_t'(index + 100);
      cmd.carr_freq = CarrFreqW'(48'h2000_0000 + offset);
      cmd.code_freq = CodeFreqW'(48'h0057_4000_0000);
      cmd.track = start_fields(c);
      cmd_valid = 1'b1;
      @(posedge clk);
      #0.2;
      cmd_valid = 1'b0;
      idle(20);
      epoch = 0;
      index += 48000;
      dump_queue.push_back(make_dump(c, gen, index, epoch++, 1'b0, 100000));
      index += 48000;
      dump_queue.push_back(make_dump(c, gen, index, epoch++, 1'b0, 100000));
      wait_dumps_taken();
      idle(MaxLatency);
      check_events(c);
    end
  endtask

  // Test: T changes at every phase of the bit, wipe-off, and refused sets
  task automatic test_tchange();
    int c = 9;
    int p = 12;
    longint index = 5000;
    int epoch = 0;
    set_t s1 = make_set(1, 1, 1'b1, 18.0, 10.0, 1.0);
    set_t s4 = make_set(4, 1, 1'b1, 15.0, 5.0, 1.0);
    set_t s5 = make_set(5, 1, 1'b1, 15.0, 5.0, 1.0);
    set_t s8 = make_set(8, 1, 1'b1, 15.0, 5.0, 1.0);
    set_t s20 = make_set(20, 1, 1'b1, 10.0, 3.0, 0.5);
    set_t s40 = make_set(40, 1, 1'b1, 5.0, 2.0, 0.5);
    set_t s25 = make_set(25, 1, 1'b1, 5.0, 2.0, 0.5);
    set_t s_fll = make_set(1, 0, 1'b1, 18.0, 10.0, 1.0);

    // Data channel, bit period 20 with phase 7, no bit sync yet
    set_tcfg(c, 1'b0, 1, 1'b0, 20, 7);
    load_set(c, s1, 1);
    send_cmd(CmdStart, c, 1, index, 48'h0400_0000, 0, 48'h0057_4000_0000);
    // Before bit sync a longer T is refused
    load_set(c, s5, 1);
    repeat (3) begin
      dump_queue.push_back(make_dump(c, 1, index, epoch++, 1'b0, 200000));
      index += 48000;
      wait_dumps_taken();
    end
    check_events(c);
    set_tcfg(c, 1'b0, 1, 1'b1, 20, 7);

    // Load sets at every bit phase, alternating between divisors and multiples
    for (int round = 0; round < 16; round++) begin
      set_t s;
      case (round % 8)
        0: s = s5;
        1: s = s40;
        2: s = s4;
        3: s = s8;
        4: s = s20;
        5: s = s1;
        6: s = s_fll;
        default: s = s25;
      endcase
      // Round 6 takes an FLL-only set under a matching channel mode, round 7
      // offers a PLL set while the channel mode is still FLL-only
      if (round % 8 == 6 || round % 8 == 7) set_tcfg(c, 1'b0, 0, 1'b1, 20, 7);
      load_set(c, s, (round == 11) ? 2 : 1);
      for (int k = 0; k < 3 + round; k++) begin
        dump_queue.push_back(make_dump(c, 1, index, epoch++, 1'b0, 200000));
        index += 48000;
        wait_dumps_taken();
      end
      // Run until the interval closes at a bit edge again
      for (int k = 0; k < 60; k++) begin
        dump_queue.push_back(make_dump(c, 1, index, epoch++, 1'b0, 200000));
        index += 48000;
        wait_dumps_taken();
      end
      check_events(c);
      if (round % 8 == 7) set_tcfg(c, 1'b0, 1, 1'b1, 20, 7);
    end

    // Pilot with a 25-chip secondary code: T = 5 before and after sync
    set_tcfg(p, 1'b1, 1, 1'b0, 0, 0);
    load_set(p, s1, 3);
    send_cmd(CmdStart, p, 3, index, 48'h0400_0000, 0, 48'h0057_4000_0000);
    load_set(p, s5, 3);
    for (int k = 0; k < 80; k++) begin
      epoch_dump_t d = make_dump(p, 3, index, k, 1'b0, 200000);
      d.pilot.sec_index = SecIndexW'((k + 11) % 25);
      d.pilot.sec_sync  = (k >= 30);
      if (k == 40) begin
        dump_queue.push_back(d);
        wait_dumps_taken();
        load_set(p, s5, 3);
      end else begin
        dump_queue.push_back(d);
      end
      index += 48000;
      wait_dumps_taken();
    end
    check_events(p);
    idle(MaxLatency);
    check(mode_changes >= 2, $sformatf("mode changes seen: %0d", mode_changes));
  endtask

  // FLL-only sets longer than one epoch, as Fallback runs them once bit sync
  // allows: T = 2, 5, 10, 20 and 40 (wiped off in 20-epoch segments), each
  // taken from a PLL set at T = 20 and left for it again
  task automatic test_fll_long();
    int c = 21;
    longint index = 7000;
    int epoch = 0;
    int lengths[5] = '{2, 5, 10, 20, 40};
    set_t s1 = make_set(1, 1, 1'b1, 18.0, 10.0, 1.0);
    set_t s20 = make_set(20, 1, 1'b1, 10.0, 3.0, 0.5);

    set_tcfg(c, 1'b0, 1, 1'b1, 20, 3);
    load_set(c, s1, 1);
    send_cmd(CmdStart, c, 1, index, 48'h0400_0000, 0, 48'h0057_4000_0000);
    load_set(c, s20, 1);
    for (int round = 0; round < 5; round++) begin
      set_tcfg(c, 1'b0, 0, 1'b1, 20, 3);
      load_set(c, make_set(lengths[round], 0, 1'b1, 18.0, 4.0, 1.0), 1);
      for (int k = 0; k < 3 * lengths[round] + 60; k++) begin
        dump_queue.push_back(make_dump(c, 1, index, epoch++, 1'b0, 200000));
        index += 48000;
        wait_dumps_taken();
      end
      set_tcfg(c, 1'b0, 1, 1'b1, 20, 3);
      load_set(c, s20, 1);
      for (int k = 0; k < 60; k++) begin
        dump_queue.push_back(make_dump(c, 1, index, epoch++, 1'b0, 200000));
        index += 48000;
        wait_dumps_taken();
      end
      check_events(c);
    end
    idle(MaxLatency);
    check(mode_changes >= 10, $sformatf("mode changes seen: %0d", mode_changes));
    check(updates_seen > 0, "updates seen");
  endtask

  // Test: lost epochs, aiding changes and a stop, with bit sync and T = 20
  task automatic test_gap();
    int c = 17;
    longint index = 7000;
    int epoch = 0;
    set_t s20 = make_set(20, 1, 1'b1, 10.0, 3.0, 0.5);
    set_t s20_open = make_set(20, 1, 1'b0, 10.0, 3.0, 0.5);
    // A dump of a channel that was never started is stale
    dump_queue.push_back(make_dump(50, 0, 123, 0, 1'b0, 300000));
    wait_dumps_taken();
    set_tcfg(c, 1'b0, 1, 1'b1, 20, 3);
    load_set(c, make_set(1, 1, 1'b1, 18.0, 10.0, 1.0), 2);
    send_cmd(CmdStart, c, 2, index, 48'h0300_0000, 500, 48'h0057_4000_0000);
    load_set(c, s20, 2);
    for (int k = 0; k < 300; k++) begin
      epoch_dump_t d;
      // Lose one epoch now and then
      if (k % 97 == 50) begin
        epoch++;
        index += 48000;
      end
      d = make_dump(c, 2, index, epoch, 1'b0, 300000);
      d.aid_on = (k >= 120 && k < 200);
      d.aid_freq = AidFreqW'(32'h0123_4567 + k);
      d.aid_rate = d.aid_on ? AidRateW'(-32'sd5000 + 37 * k) : '0;
      dump_queue.push_back(d);
      epoch++;
      index += 48000;
      wait_dumps_taken();
      // Open loop with nonzero gains for a while, then closed again
      if (k == 140) load_set(c, s20_open, 2);
      if (k == 230) load_set(c, s20, 2);
    end
    check_events(c);
    // After a stop every dump is stale
    send_cmd(CmdStop, c, 3, 0, 0, 0, 0);
    repeat (3) begin
      dump_queue.push_back(make_dump(c, 2, index, epoch++, 1'b0, 300000));
      index += 48000;
      wait_dumps_taken();
    end
  endtask

  // Test: losses of more than a bit period and a wrap of the epoch field,
  // after which the bit count must still follow the epoch number
  task automatic test_gap_long();
    int c = 19;
    longint index = 9000;
    int epoch = 65400;
    set_tcfg(c, 1'b0, 1, 1'b1, 20, 3);
    load_set(c, make_set(1, 1, 1'b1, 18.0, 10.0, 1.0), 2);
    send_cmd(CmdStart, c, 2, index, 48'h0300_0000, 500, 48'h0057_4000_0000);
    load_set(c, make_set(20, 1, 1'b1, 10.0, 3.0, 0.5), 2);
    for (int k = 0; k < 300; k++) begin
      if (k == 50 || k == 150 || k == 220) begin
        int lost = (k == 50) ? 25 : ((k == 150) ? 47 : 20);
        epoch += lost;
        index += 48000 * lost;
      end
      dump_queue.push_back(make_dump(c, 2, index, epoch, 1'b0, 300000));
      epoch++;
      index += 48000;
      wait_dumps_taken();
    end
    check(epoch > 65536, "the run crossed the wrap of the epoch field");
    check(updates_seen > 0, "updates after the losses");
  endtask

  // Test: saturation of the update words with extreme gains and start values
  task automatic test_saturate();
    int c = 21;
    longint index = 3000;
    set_t s = make_set(1, 1, 1'b1, 18.0, 10.0, 1.0);
    for (int k = 0; k < 7; k++) begin
      s.mant[k] = 65535;
      s.expo[k] = 0;
    end
    set_tcfg(c, 1'b0, 1, 1'b0, 20, 0);
    load_set(c, s, 1);
    send_cmd(CmdStart, c, 1, index, 48'h7fff_ffff_fff0, 32'h7fff_0000, 48'h0000_0000_0100);
    for (int k = 0; k < 40; k++) begin
      index += 48000;
      dump_queue.push_back(make_dump(c, 1, index, k, 1'b0, 8000000));
      wait_dumps_taken();
      idle(70);
    end
    idle(MaxLatency);
    check(updates_seen == 40, $sformatf("updates seen %0d", updates_seen));
  endtask

  // Test: register map, read back and errors
  task automatic test_regs();
    logic [31:0] value, expected;
    int   c = 33;
    set_t s = make_set(1, 1, 1'b1, 18.0, 10.0, 1.0);
    // Staging registers read back their fields
    for (int k = 0; k < 8; k++) begin
      logic [31:0] data = $urandom;
      reg_write(RegAddrW'(20'h04000 + 4 * k), data);
      reg_read(RegAddrW'(20'h04000 + 4 * k), value);
      expected = (k == 0) ? (data & 32'h0103_33ff) : (data & 32'h003f_ffff);
      check(value == expected, $sformatf("staging register %0d: %h expected %h", k, value, expected
            ));
    end
    // Channel configuration
    set_tcfg(c, 1'b1, 1, 1'b1, 17, 5);
    reg_read(chan_reg(c, 0), value);
    check(value == 32'h0511_0111, $sformatf("TRACK_CFG %h", value));
    // Status and lock word of a started channel with a taken set
    set_tcfg(c, 1'b0, 1, 1'b0, 20, 0);
    load_set(c, s, 6);
    reg_read(chan_reg(c, 8), value);
    check(value[16] == 1'b1, "set pending before the start");
    send_cmd(CmdStart, c, 6, 100, 48'h10_0000, 0, 48'h0057_4000_0000);
    idle(20);
    reg_read(chan_reg(c, 8), value);
    check(value == {7'd0, 1'b1, 4'd6, 3'd0, 1'b0, 3'd0, 1'b1, 2'd0, 2'd1, 8'd1}, $sformatf(
          "TRACK_STATUS %h", value));
    reg_read(chan_reg(c, 16), value);
    check(value == {8'd1, 1'b0, 2'd1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1}, $sformatf(
          "LOCK_STATUS %h", value));
    check(lock_status[c] == value[15:0], "lock status port equals the register");
    reg_read(20'h04020, value);
    check(int'(value) == take_count, $sformatf("GAIN_TAKE_COUNT %0d", value));
    reg_read(20'h04024, value);
    check(int'(value) == drop_count, $sformatf("GAIN_DROP_COUNT %0d", value));
    check_events(c);
    // A stop clears the running bit
    send_cmd(CmdStop, c, 7, 0, 0, 0, 0);
    idle(4);
    reg_read(chan_reg(c, 8), value);
    check(value[24] == 1'b0 && value[23:20] == 4'd7, $sformatf("TRACK_STATUS after stop %h", value
          ));
    check(lock_status[c][0] == 1'b0, "lock status after stop");
    // A set with T = 0 is dropped at the start, and the counters clear on a write
    s.t = 0;
    load_set(c, s, 8);
    send_cmd(CmdStart, c, 8, 100, 48'h10_0000, 0, 48'h0057_4000_0000);
    idle(20);
    check_events(c);
    reg_read(20'h04024, value);
    check(int'(value) == drop_count, $sformatf("GAIN_DROP_COUNT %0d", value));
    reg_write(20'h04020, 32'h0);
    reg_write(20'h04024, 32'h0);
    reg_read(20'h04020, value);
    check(value == '0, "GAIN_TAKE_COUNT cleared");
    reg_read(20'h04024, value);
    check(value == '0, "GAIN_DROP_COUNT cleared");
    // GAIN_LOAD reads zero
    reg_read(chan_reg(c, 4), value);
    check(value == '0, "GAIN_LOAD reads zero");
    // Errors: read-only writes, unassigned offsets
    expect_error = 1'b1;
    reg_write(chan_reg(c, 8), 32'hffff_ffff);
    reg_write(chan_reg(c, 16), 32'hffff_ffff);
    reg_read(chan_reg(c, 20), value);
    reg_read(20'h04028, value);
    reg_write(20'h04002, 32'h1);
    expect_error = 1'b0;
    reg_read(chan_reg(c, 0), value);
    check(value == 32'h0014_0010, $sformatf("TRACK_CFG unchanged by errors %h", value));
    // Reads change nothing, whatever the write data lines carry
    reg_write(20'h04004, 32'h0012_3456);
    for (int k = 0; k < 2; k++) begin
      reg_access(1'b0, 20'h04004, 32'hffff_ffff, value);
      check(value == 32'h0012_3456, $sformatf("GAIN_GC read %0d: %h", k, value));
      reg_access(1'b0, chan_reg(c, 0), 32'h0, value);
      check(value == 32'h0014_0010, $sformatf("TRACK_CFG read %0d: %h", k, value));
    end
    // Adaptive operation: GAIN_LOAD refused, the bit reads back
    reg_write(chan_reg(c, 0), 32'h0014_1010);
    reg_read(chan_reg(c, 0), value);
    check(value == 32'h0014_1010, $sformatf("TRACK_CFG with ADAPTIVE %h", value));
    expect_error = 1'b1;
    reg_write(chan_reg(c, 4), 32'h9);
    expect_error = 1'b0;
    reg_read(chan_reg(c, 8), value);
    check(value[16] == 1'b0, "GAIN_LOAD of an adaptive channel left a set pending");
    reg_write(chan_reg(c, 0), 32'h0014_0010);
    // The gain and lock regions answer from their own units, other
    // addresses with SLVERR
    reg_read(20'h05004, value);
    check(value == 32'h8, $sformatf("GAIN_CN0_STEP through tracking %h", value));
    reg_read(20'h06024, value);
    check(value == 32'h0140_0140, $sformatf("MODE_CN0 through tracking %h", value));
    expect_error = 1'b1;
    reg_read(20'h07000, value);
    reg_write(20'h0F000, 32'h1);
    expect_error = 1'b0;
  endtask

  // Test: commands on consecutive cycles, with a restart and a stop of
  // channels whose starts are still pending
  task automatic test_cmd_burst();
    chan_cmd_t burst[$];
    logic [31:0] value;
    for (int c = 0; c < N; c++) begin
      set_tcfg(c, 1'b0, 1, 1'b0, 20, 0);
      if (c != 5) load_set(c, make_set(1, 1, 1'b1, 18.0, 10.0, 1.0), 1);
    end
    for (int c = 0; c < N; c++) begin
      chan_cmd_t k = '0;
      k.op = CmdStart;
      k.chan = chan_t'(c);
      k.gen = gen_t'(1);
      k.start_index = sample_index_t'(1000 + c);
      k.carr_freq = CarrFreqW'(longint'($urandom) * 1024);
      k.carr_rate = CarrRateW'(int'($urandom_range(0, 2000)) - 1000);
      k.code_freq = CodeFreqW'(48'h0057_4000_0000 + longint'($urandom));
      k.track = start_fields(c);
      burst.push_back(k);
      if (c == 40) begin
        k.chan = chan_t'(5);
        k.gen = gen_t'(2);
        k.carr_freq = CarrFreqW'(48'h0300_0000);
        k.track = start_fields(5);
        burst.push_back(k);
        k = '0;
        k.op = CmdStop;
        k.chan = chan_t'(7);
        k.gen = gen_t'(2);
        burst.push_back(k);
      end
    end
    @(negedge clk);
    foreach (burst[i]) begin
      cmd = burst[i];
      cmd_valid = 1'b1;
      @(negedge clk);
    end
    cmd_valid = 1'b0;
    idle(300);
    for (int c = 0; c < N; c++) begin
      reg_read(chan_reg(c, 8), value);
      check(value[25] == 1'b0, $sformatf("start of channel %0d still pending", c));
      check(value[24] == (c != 7), $sformatf("channel %0d running", c));
    end
    load_set(5, make_set(1, 1, 1'b1, 18.0, 10.0, 1.0), 2);
    for (int round = 0; round < 3; round++) begin
      for (int c = 0; c < N; c++) begin
        dump_queue.push_back(make_dump(
                             c, (c == 5) ? 2 : 1, 48000 * (round + 1) + c, round, 1'b0, 4_000_000));
      end
      wait_dumps_taken();
      idle(MaxLatency + 20);
    end
    check(updates_seen == 3 * (N - 2) + 2, $sformatf("updates seen %0d", updates_seen));
  endtask

  // A dump on the grid, and a command of the same channel a given number of
  // cycles after the dump transfers
  task automatic dump_then_command(epoch_dump_t d, int delay, chan_cmd_t k, output longint t_dump);
    do @(negedge clk); while (dut.u_engine.u_sum.slot_q != 2'd0 || dump_valid || cmd_valid);
    dump = d;
    dump_valid = 1'b1;
    t_dump = cycle + 1;
    repeat (delay) @(negedge clk);
    cmd = k;
    cmd_valid = 1'b1;
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  function automatic chan_cmd_t make_cmd(chan_op_e op, int c, int gen, longint start_index);
    chan_cmd_t k = '0;
    k.op = op;
    k.chan = chan_t'(c);
    k.gen = gen_t'(gen);
    k.start_index = sample_index_t'(start_index);
    k.carr_freq = CarrFreqW'(48'h0200_0000);
    k.code_freq = CodeFreqW'(48'h0057_4000_0000);
    k.track = start_fields(c);
    return k;
  endfunction

  // Test: a stop or a restart in the send cycle of each stream that leaves the
  // loop engine with a generation, and in the cycles around it. A channel in
  // host operation gives the epoch and interval observations and the update,
  // one in adaptive operation the lock unit's gain status as well.
  task automatic test_send_cycle();
    int host = 23;
    int adaptive = 24;
    string streams[4] = '{"epoch observation", "interval observation", "update", "gain status"};
    set_t s1 = make_set(1, 1, 1'b1, 18.0, 10.0, 1.0);
    longint index = 4000;
    int epoch = 0;
    int gain_seen = 0;
    int gain_missed = 0;

    set_tcfg(host, 1'b0, 1, 1'b0, 20, 0);
    reg_write(chan_reg(adaptive, 0), 32'h0014_1000);
    m_free[adaptive] = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      int c = (pass == 0) ? host : adaptive;
      int gen = 1;
      int send[string];
      int offsets[$];
      bit running = 1'b0;
      longint t_dump;
      free_running = (c == adaptive);

      for (int round = -1; round < 2 * offsets.size() || round < 0; round++) begin
        int delay;
        chan_op_e op;
        epoch_dump_t d;
        // Start the channel again after a stop, and give it a closed loop
        if (!running) begin
          send_cmd(CmdStart, c, gen, index, 48'h0200_0000, 0, 48'h0057_4000_0000);
          running = 1'b1;
          epoch = 0;
        end
        if (c == host) load_set(c, s1, gen);
        idle(300);
        repeat (2) begin
          index += 48000;
          dump_queue.push_back(make_dump(c, gen, index, epoch++, 1'b0, 200000));
          wait_dumps_taken();
          idle(120);
        end

        // The first round has no command and gives the send cycles
        seen_at.delete();
        index += 48000;
        d = make_dump(c, gen, index, epoch++, 1'b0, 200000);
        if (round < 0) begin
          dump_queue.push_back(d);
          wait_dumps_taken();
          t_dump = last_transfer;
          idle(150);
          foreach (streams[s]) begin
            string key = $sformatf("%s %0d", streams[s], c);
            if (seen_at.exists(key)) begin
              send[streams[s]] = int'(seen_at[key] - t_dump);
              for (int k = send[streams[s]] - 3; k <= send[streams[s]] + 3; k++)
                if (k >= 0) offsets.push_back(k);
            end
          end
          check(send.exists("epoch observation"), "epoch observation seen");
          if (c == host) begin
            check(send.exists("interval observation") && send.exists("update"),
                  "interval observation and update seen");
          end else begin
            check(send.exists("gain status"), "gain status seen");
          end
          offsets.push_back(0);
          offsets = offsets.unique();
          foreach (send[s]) $display("send cycle of the %s on channel %0d: %0d", s, c, send[s]);
          continue;
        end

        delay = offsets[round / 2];
        op = (round % 2 == 0) ? CmdStop : CmdStart;
        gen = (gen + 1) % 16;
        dump_then_command(d, delay, make_cmd(op, c, gen, index + 100), t_dump);
        idle(150);
        check(last_transfer == t_dump, "dump transferred in its grid cycle");
        check(restart_cycle[c] == t_dump + delay, "command cycle");
        foreach (send[s]) begin
          string key = $sformatf("%s %0d", s, c);
          if (s == "gain status") begin
            if (seen_at.exists(key)) gain_seen++;
            else gain_missed++;
          end else begin
            check(seen_at.exists(key) == (send[s] < delay), $sformatf(
                  "%s of channel %0d with a command %0d cycles after the dump", s, c, delay));
            if (seen_at.exists(key))
              check(seen_at[key] - t_dump == send[s], $sformatf("%s in its send cycle", s));
          end
        end
        running = (op == CmdStart);
        if (op == CmdStop) gen = (gen + 1) % 16;
      end
      send_cmd(CmdStop, c, (gen + 1) % 16, 0, 0, 0, 0);
      idle(MaxLatency);
    end
    free_running = 1'b0;
    check(gain_seen > 0 && gain_missed > 0, $sformatf(
          "gain status both sent and withheld around its send cycle (%0d, %0d)", gain_seen,
          gain_missed));
  endtask

  // False-lock steps, forced into the waiting flops in place of the lock
  // unit's output
  freq_step_t forced_step;

  task automatic inject_step(int c, int gen, bit down);
    forced_step = '{chan: chan_t'(c), gen: gen_t'(gen), down: down};
    force dut.step_event = forced_step;
    force dut.step_valid = 1'b1;
    @(negedge clk);
    release dut.step_valid;
    release dut.step_event;
  endtask

  task automatic next_interval(int c, int gen, ref longint index, ref int epoch, input longint samples);
    index += samples;
    dump_queue.push_back(make_dump(c, gen, index, epoch++, 1'b0, 200000));
    wait_dumps_taken();
    idle(150);
  endtask

  // Test: a host channel whose waiting flops take steps as an adaptive
  // channel's would. A step waits through intervals without a closed loop
  // and rides on the first closed-loop update, which adds S to the frequency
  // state for each sample count. A step that comes after the take waits for
  // the next update, and around the take cycle each step is applied exactly
  // once. A start drops the waiting step, and a step of the start cycle, of
  // an old generation or of a host channel is dropped.
  task automatic test_false_lock_step();
    int c = 9;
    int gen = 1;
    int epoch = 0;
    longint index = 5000;
    longint counts[7] = '{80, 150, 190, 1023, 48000, 20_000_000, 0};
    longint want[7] = '{80, 150, 190, 1023, 48000, 24'hFF_FFFF, 0};
    set_t closed = make_set(1, 1, 1'b1, 18.0, 10.0, 1.0);
    set_t held = make_set(1, 1, 1'b0, 18.0, 10.0, 1.0);
    int applied, take_offset;
    longint take_at, transfer_at;

    // S at most 2^-17 below half a cycle over N samples, never above
    foreach (want[k]) begin
      real ratio;
      if (want[k] == 0) continue;
      ratio = real'(step_size(want[k])) / (9223372036854775808.0 / real'(want[k]));
      check(ratio > 1.0 - 2.0 ** -17 && ratio <= 1.0, $sformatf("S of %0d samples is %0.9f of 2^63 / N", want[k], ratio));
    end
    check(step_size(0) == 0, "S of no samples");

    set_tcfg(c, 1'b0, 1, 1'b0, 20, 0);
    step_adaptive[c] = 1'b1;
    force dut.u_sync.adaptive_i = step_adaptive;
    send_cmd(CmdStart, c, gen, index, 48'h0200_0000, 0, 48'h0057_4000_0000);
    idle(300);
    check(dut.u_lock.adaptive_i[c] == 1'b0, "the lock unit still sees a host channel");

    // Waits through the open set and a set with the loop disabled
    inject_step(c, gen, 1'b0);
    repeat (2) next_interval(c, gen, index, epoch, 48000);
    load_set(c, held, gen);
    repeat (3) next_interval(c, gen, index, epoch, 48000);
    check(m_step_wait[c] && takes == 0 && steps_applied == 0, "a step waits while the loop is disabled");
    load_set(c, closed, gen);
    for (int k = 0; k < 3 && steps_applied == 0; k++) next_interval(c, gen, index, epoch, 48000);
    check(takes == 1 && steps_applied == 1, $sformatf("the first closed-loop update takes the step (%0d takes)", takes));

    // One step per update, up and down, at each sample count
    foreach (counts[k]) begin
      inject_step(c, gen, k % 2 == 1);
      next_interval(c, gen, index, epoch, counts[k]);
      check(steps_applied == k + 2 && step_counts[k+1] == want[k], $sformatf(
            "step of the update after %0d samples applied with N = %0d", counts[k], step_counts[k+1]));
    end

    // A step just after the take of another waits for the next update
    applied = steps_applied;
    inject_step(c, gen, 1'b0);
    fork
      begin
        do @(posedge clk); while (!(dut.step_take && int'(dut.step_chan) == c));
        take_at = cycle;
        @(negedge clk);
        inject_step(c, gen, 1'b1);
      end
    join_none
    next_interval(c, gen, index, epoch, 48000);
    take_offset = int'(take_at - last_transfer);
    $display("false_lock_step: take %0d cycles after the dump", take_offset);
    check(steps_applied == applied + 1 && m_step_wait[c], "a step after the take waits");
    next_interval(c, gen, index, epoch, 48000);
    check(steps_applied == applied + 2, "a late step rides on the next update");

    // Steps around the take cycle are applied once each
    for (int d = take_offset - 2; d <= take_offset + 1; d++) begin
      applied = steps_applied;
      fork
        begin
          do @(posedge clk); while (!(dump_valid && dump_ready && int'(dump.chan) == c));
          transfer_at = cycle;
          repeat (d - 1) @(posedge clk);
          @(negedge clk);
          inject_step(c, gen, d % 2 == 0);
        end
      join_none
      repeat (2) next_interval(c, gen, index, epoch, 48000);
      check(steps_applied == applied + 1 && !m_step_wait[c], $sformatf(
            "a step %0d cycles after the dump applied once", d));
    end

    // A start drops the waiting step, and so is a step of the start's cycle
    // or of the old generation
    applied = steps_applied;
    inject_step(c, gen, 1'b0);
    check(m_step_wait[c], "step waiting before the restart");
    gen++;
    forced_step = '{chan: chan_t'(c), gen: gen_t'(gen), down: 1'b0};
    @(negedge clk);
    cmd = make_cmd(CmdStart, c, gen, index + 100);
    cmd_valid = 1'b1;
    force dut.step_event = forced_step;
    force dut.step_valid = 1'b1;
    @(negedge clk);
    cmd_valid = 1'b0;
    release dut.step_valid;
    release dut.step_event;
    inject_step(c, gen - 1, 1'b0);
    idle(300);
    epoch = 0;
    index += 100;
    load_set(c, closed, gen);
    repeat (4) next_interval(c, gen, index, epoch, 48000);
    check(steps_applied == applied && !m_step_wait[c], "no step after the restart");

    // A host channel's step is dropped
    step_adaptive[c] = 1'b0;
    release dut.u_sync.adaptive_i;
    inject_step(c, gen, 1'b0);
    repeat (2) next_interval(c, gen, index, epoch, 48000);
    check(steps_applied == applied && !m_step_wait[c], "no step on a host channel");
    check(steps_applied == 14, $sformatf("%0d steps applied", steps_applied));
  endtask

  // Test: a start sum pending on every channel at once. Starts come one a
  // cycle, each for a channel whose last start has already entered, faster
  // than the loop engine takes them, until all 64 wait. Every channel must
  // then enter in time and run with the values of its last start.
  task automatic test_all_pending();
    int gen[N];
    int commands = 0;
    longint full_at = -1;
    longint drained_at = -1;
    logic [31:0] value;
    set_t s1 = make_set(1, 1, 1'b1, 18.0, 10.0, 1.0);

    for (int c = 0; c < N; c++) begin
      set_tcfg(c, 1'b0, 1, 1'b0, 20, 0);
      gen[c] = 0;
    end
    @(negedge clk);
    while (full_at < 0 && commands < 8 * N) begin
      int c = -1;
      for (int j = 0; j < N && c < 0; j++)
        if (!dut.start_pending[(commands + j) % N]) c = (commands + j) % N;
      if (c < 0) c = commands % N;
      gen[c] = (gen[c] + 1) % 16;
      cmd = make_cmd(CmdStart, c, gen[c], 1000 + 7 * commands);
      cmd.carr_freq = CarrFreqW'(48'h0100_0000 + 4096 * commands);
      cmd.carr_rate = CarrRateW'(commands - 100);
      cmd_valid = 1'b1;
      commands++;
      @(negedge clk);
      cmd_valid = 1'b0;
      if (&dut.start_pending) full_at = cycle;
    end
    check(full_at >= 0, $sformatf("a start pending on every channel after %0d commands", commands));

    // Every pending start enters within 4 N + 8 cycles of its last command
    while (drained_at < 0 && cycle < full_at + 8 * N) begin
      @(negedge clk);
      if (dut.start_pending == '0) drained_at = cycle;
    end
    $display("all_pending: %0d starts, all 64 pending at cycle %0d, none pending from cycle %0d",
             commands, full_at, drained_at);
    check(drained_at >= 0 && drained_at - full_at <= 4 * N + 8, $sformatf(
          "the pending starts entered within %0d cycles", drained_at - full_at));
    idle(20);
    for (int c = 0; c < N; c++) begin
      reg_read(chan_reg(c, 8), value);
      check(value[25:20] == {1'b0, 1'b1, 4'(gen[c])}, $sformatf(
            "TRACK_STATUS of channel %0d: %h, generation %0d", c, value, gen[c]));
    end

    // Each channel's last start values carry its loop, checked update by update
    for (int c = 0; c < N; c++) load_set(c, s1, gen[c]);
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < N; c++)
        dump_queue.push_back(make_dump(c, gen[c], 48000 * (round + 1) + 4000 + c, round, 1'b0,
                                       4_000_000));
      wait_dumps_taken();
      idle(MaxLatency + 20);
    end
    check(updates_seen == N, $sformatf("updates seen %0d", updates_seen));
  endtask

  initial begin
    string test;
    test = "throughput";
    void'($value$plusargs("TEST=%s", test));
    for (int c = 0; c < N; c++) begin
      tcfg[c] = '{pilot: 1'b0, mode: 0, bit_sync: 1'b0, pb: 0, bp: 0};
      m_running[c] = 1'b0;
      m_gen[c] = 0;
      m_events[c] = 0;
      p_valid[c] = 1'b0;
      restart_cycle[c] = 0;
      m_free[c] = 1'b0;
      cfg[c].pilot.sec_len = (c == 12) ? SecLenW'(25) : SecLenW'(0);
    end
    stage   = open_set();
    stage.t = 0;
    idle(3);
    rst_n = 1'b1;
    idle(3);
    case (test)
      "throughput": test_throughput();
      "restart": test_restart();
      "restart_set": test_restart_set();
      "tchange": test_tchange();
      "fll_long": test_fll_long();
      "gap": test_gap();
      "regs": test_regs();
      "saturate": test_saturate();
      "cmd_burst": test_cmd_burst();
      "gap_long": test_gap_long();
      "send_cycle": test_send_cycle();
      "all_pending": test_all_pending();
      "false_lock_step": test_false_lock_step();
      default: check(1'b0, {"unknown test ", test});
    endcase
    idle(MaxLatency);
    check(exp_disc.size() == 0 || exp_disc[0].optional,
          "every expected interval reached the discriminators");
    foreach (exp_upd[i]) check(exp_upd[i].optional, "every expected update arrived");
    $display("loop engine: %0d transfers, largest latency %0d cycles, %0d updates", transfers,
             max_latency, updates_seen);
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish within %0d cycles", Watchdog);
  end

endmodule
