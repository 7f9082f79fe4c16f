// Directed checks of the gain unit against a real-arithmetic model of its
// specification, the noise bandwidth of its PIF sets, and the solve budget
`timescale 1ns / 1ps

module tb_gain_checks #(
    parameter int NumChannels = 64
);

  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import lgn_gain_pkg::*;

  localparam real Ts = 1.0 / 48.0e6;
  localparam real Pi = 3.14159265358979;
  localparam real WaveL1 = 299792458.0 / 1575.42e6;
  localparam real WaveL5 = 299792458.0 / 1176.45e6;
  localparam int EpochBudget = 384000;

  typedef real mat3_t[3][3];

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.3 clk = !clk;

  // DUT
  logic status_valid, cmd_valid, jerk_valid, result_valid, result_ready, limit;
  gain_status_t status;
  chan_cmd_t cmd;
  aid_jerk_t jerk;
  gain_result_t result;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  logic hold_valid;
  hold_result_t hold_out;

  lgn_gain #(
      .NumChannels(NumChannels)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .status_valid_i(status_valid),
      .status_i      (status),
      .cmd_valid_i   (cmd_valid),
      .cmd_i         (cmd),
      .jerk_valid_i  (jerk_valid),
      .jerk_i        (jerk),
      .result_valid_o(result_valid),
      .result_o      (result),
      .result_ready_i(result_ready),
      .hold_valid_o  (hold_valid),
      .hold_o        (hold_out),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (reg_rsp),
      .limit_o       (limit)
  );

  int checks = 0;
  int errors = 0;
  int limit_pulses = 0;
  longint cycle = 0;
  string test_name;
  string gain_file;
  int ready_percent = 100;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && limit) limit_pulses <= limit_pulses + 1;
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $error("%s: %s", test_name, what);
    end
  endfunction

  // Register formats
  function automatic logic [31:0] real_word(real value);
    int e;
    int m;
    if (value <= 0.0) return '0;
    e = 0;
    while (value / (2.0 ** e) >= 65536.0) e++;
    while (value / (2.0 ** e) < 32768.0) e--;
    m = $rtoi(value / (2.0 ** e) + 0.5);
    if (m > 65535) begin
      m = m / 2;
      e++;
    end
    return {8'd0, 8'(e), 16'(m)};
  endfunction

  function automatic real word_real(logic [31:0] word);
    int expo;
    expo = int'($signed(word[23:16]));
    return real'(word[15:0]) * (2.0 ** expo);
  endfunction

  function automatic logic [31:0] slope_word(real value);
    return 32'(16'($rtoi(value * 4096.0 + ((value < 0.0) ? -0.5 : 0.5))));
  endfunction

  function automatic real gain_value(gain_t g);
    int expo;
    expo = -(16 + int'(g.expo));
    return real'(g.mant) * (2.0 ** expo);
  endfunction

  // Register bus
  task automatic reg_access(input logic write, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    do @(negedge clk); while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    reg_req = '0;
  endtask

  task automatic reg_write(input logic [19:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic error;
    reg_access(1'b1, addr, wdata, rdata, error);
    check(!error, $sformatf("write of 0x%05h answered an error", addr));
  endtask

  task automatic reg_read(input logic [19:0] addr, output logic [31:0] rdata);
    logic error;
    reg_access(1'b0, addr, '0, rdata, error);
    check(!error, $sformatf("read of 0x%05h answered an error", addr));
  endtask

  function automatic logic [19:0] chan_addr(int c, int offset);
    return 20'h50000 + 20'(c * 256 + offset);
  endfunction

  typedef struct {
    real b1_pif, mu1_pif, b1_kf, mu1_kf, b2, e2, b3, e3;
  } coef_row_t;

  typedef struct {
    real gc, gf, gr, hf, hr, bn, fbw, settle;
  } model_gains_t;

  typedef struct {
    int gen;
    bit active;
    int t;
    int level;
    bit level_valid;
    bit kalman;
    int epoch_ms;
    int band;
    real aided_jerk;
    bit jerk_held;
    bit aid_on;
    bit pilot;
    bit one_epoch_data;
    bit absent;
    bit false_lock;
    bit fl_strong;
    bit has_status;
  } chan_model_t;

  // Expected set of one solve
  typedef struct {
    bit known;
    int t;
    int mode_bits;
    int pll;
    int fll;
    model_gains_t g;
    real rel;
    bit kalman;
    bit limited;
    int iterations;
    real spacing;
    bit hold_valid;
    bit hold_ok;
  } expected_t;

  // Real-arithmetic model of the specification, in a class of static
  // methods so that the simulators keep one copy of it
  class gain_model;

    static function automatic real absr(real x);
      return (x < 0.0) ? -x : x;
    endfunction

    static function automatic real log2r(real x);
      return $ln(x) / $ln(2.0);
    endfunction

    // Configuration as the model sees it

    static coef_row_t rows[12];
    static real bounds[5];
    static real hyst = 0.5;
    static real k_factor = 1.0;
    static real floor_qa = 0.01;
    static real jerk_default = 0.0;
    static real tol = 2.0 ** -10;
    static int iter_limit = 48;
    static real pullin_bw = 10.0;
    static real pullin_table[7] = '{4.0, 8.0, 12.0, 12.0, 12.0, 12.0, 12.0};
    static real start_bn = 50.0;
    static int start_cn0 = 560;
    static bit start_kalman = 0;
    static int entry_fll = 0;
    static real entry_qa = 0.0;
    static int fallback_half = 10;
    static int pll_states = 3;
    static int start_fll = 2;
    static int fallback_fll = 2;
    static int adaptive_fll = 0;
    static int pullin_fll = 2;
    static int start_pll = 3;
    static int osc = 0;
    static bit osc_small = 0;
    static real corr_table[61][5];

    // Channel state of the model

    static chan_model_t chans[NumChannels];

    // Model: PIF gains of one loop form (0 to 2 PLL 1 to 3 states, 3 and 4 FLL)

    static function automatic real correction(int form, real log2x);
      real pos;
      int index;
      pos = (log2x + 10.0) * 8.0;
      if (pos < 0.0) pos = 0.0;
      if (pos > 60.0) pos = 60.0;
      index = $floor(pos);
      if (index >= 60) return corr_table[60][form];
      return corr_table[index][form] + (pos - index) * (corr_table[index+1][form] -
                                                        corr_table[index][form]);
    endfunction

    // Three time constants of the slowest pole, in ms: 1/(4 B) for one state, damping
    // 0.707 at B / 0.53 for two, and the slow pair -0.14847 (B / 0.7845) of the PIF
    // third-order loop
    static function automatic real settle_time(int form, real bandwidth);
      real tau;
      case (form)
        0, 3: tau = 1.0 / (4.0 * bandwidth);
        2: tau = 0.7845 / (0.14847 * bandwidth);
        default: tau = 0.53 / (0.707 * bandwidth);
      endcase
      return 3000.0 * tau;
    endfunction

    static function automatic void pif(int form, real bandwidth, real ti, inout model_gains_t g,
                                       input bit set_bn, input real ratio = 2.0);
      real x, bd, w;
      x = bandwidth * ti;
      if (x < 2.0 ** -10) x = 2.0 ** -10;
      if (x > 2.0 ** -2.5) x = 2.0 ** -2.5;
      if (set_bn) g.bn = x / ti;
      if (form >= 3) g.fbw = x / ti;
      // An FLL assist settles behind its PLL and does not count
      if (set_bn && settle_time(form, x / ti) > g.settle) g.settle = settle_time(form, x / ti);
      bd = correction(form, log2r(x)) * x / ti;
      case (form)
        0: g.gc = 4.0 * bd * Ts;
        1: begin
          w = bd / 0.53;
          g.gc = 1.414 * w * Ts;
          g.gf = w * w * ti * Ts;
        end
        2: begin
          w = bd / 0.7845;
          g.gc = 2.4 * w * Ts;
          g.gf = 1.1 * w * w * ti * Ts;
          g.gr = w * w * w * ti * Ts * Ts;
        end
        3: g.hf = 4.0 * bd * Ts * ratio;
        default: begin
          w = bd / 0.53;
          g.hf = 1.414 * w * Ts * ratio;
          g.hr = w * w * Ts * Ts * ratio;
        end
      endcase
    endfunction

    // Pull-in bandwidth of a C/N0 code: the base before an estimate, then bins of 2 dB-Hz
    static function automatic real pullin_at(int cn0);
      int bin;
      if (cn0 == 0) return pullin_bw;
      bin = (cn0 > 352) ? (cn0 - 352) / 32 : 1;
      if (bin < 1) bin = 1;
      if (bin > 7) bin = 7;
      return pullin_table[bin - 1];
    endfunction

    static function automatic int level_count(real y);
      int n = 0;
      for (int i = 0; i < 5; i++) if (bounds[i] <= y) n++;
      return n;
    endfunction

    // Doubling recursion of the specification
    static function automatic mat3_t mul3(mat3_t a, mat3_t b);
      mat3_t r;
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) begin
          r[i][j] = 0.0;
          for (int l = 0; l < 3; l++) r[i][j] += a[i][l] * b[l][j];
        end
      end
      return r;
    endfunction

    static function automatic mat3_t add3(mat3_t a, mat3_t b);
      mat3_t r;
      for (int i = 0; i < 3; i++) for (int j = 0; j < 3; j++) r[i][j] = a[i][j] + b[i][j];
      return r;
    endfunction

    static function automatic mat3_t transpose3(mat3_t a);
      mat3_t r;
      for (int i = 0; i < 3; i++) for (int j = 0; j < 3; j++) r[i][j] = a[j][i];
      return r;
    endfunction

    static function automatic mat3_t inverse3(mat3_t v);
      mat3_t r;
      real det;
      r[0][0] = v[1][1] * v[2][2] - v[1][2] * v[2][1];
      r[0][1] = v[0][2] * v[2][1] - v[0][1] * v[2][2];
      r[0][2] = v[0][1] * v[1][2] - v[0][2] * v[1][1];
      r[1][0] = v[1][2] * v[2][0] - v[1][0] * v[2][2];
      r[1][1] = v[0][0] * v[2][2] - v[0][2] * v[2][0];
      r[1][2] = v[0][2] * v[1][0] - v[0][0] * v[1][2];
      r[2][0] = v[1][0] * v[2][1] - v[1][1] * v[2][0];
      r[2][1] = v[0][1] * v[2][0] - v[0][0] * v[2][1];
      r[2][2] = v[0][0] * v[1][1] - v[0][1] * v[1][0];
      det = v[0][0] * r[0][0] + v[0][1] * r[1][0] + v[0][2] * r[2][0];
      for (int i = 0; i < 3; i++) for (int j = 0; j < 3; j++) r[i][j] = r[i][j] / det;
      return r;
    endfunction

    static function automatic bit settled(real k[3], real kp[3]);
      for (int i = 0; i < 3; i++) if (absr(k[i] - kp[i]) > tol * absr(k[i])) return 0;
      return 1;
    endfunction

    static function automatic void kalman(int n, real qa, real wave, real ti, real c,
                                          output real k[3], output int iterations,
                                          output bit limited);
      mat3_t a, q, m, ak, g, h, w, x, y, ak_next, g_next, h_next;
      real qc, r;
      real kp[3];
      bit done;
      qc = qa / (wave * wave);
      a = '{'{1.0, ti, ti * ti / 2.0}, '{0.0, 1.0, ti}, '{0.0, 0.0, 1.0}};
      q = '{'{qc * (ti ** 5) / 20.0, qc * (ti ** 4) / 8.0, qc * (ti ** 3) / 6.0},
            '{qc * (ti ** 4) / 8.0, qc * (ti ** 3) / 3.0, qc * ti * ti / 2.0},
            '{qc * (ti ** 3) / 6.0, qc * ti * ti / 2.0, qc * ti}};
      // Forms of fewer states: identity and zero beyond the top-left block
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) begin
          if (i >= n || j >= n) begin
            a[i][j] = (i == j) ? 1.0 : 0.0;
            q[i][j] = 0.0;
          end
        end
      end
      r = (1.0 + 1.0 / (2.0 * ti * c)) / (2.0 * ti * c) / (4.0 * Pi * Pi);
      k = '{0.0, 0.0, 0.0};
      done = 0;
      iterations = 0;
      ak = transpose3(a);
      g = '{default: '{default: 0.0}};
      g[0][0] = 1.0 / r;
      h = q;
      while (!done && iterations < iter_limit) begin
        m = mul3(g, h);
        for (int i = 0; i < 3; i++) m[i][i] += 1.0;
        w = inverse3(m);
        x = mul3(w, ak);
        y = mul3(w, g);
        ak_next = mul3(ak, x);
        g_next = add3(g, mul3(mul3(ak, y), transpose3(ak)));
        h_next = add3(h, mul3(transpose3(ak), mul3(h, x)));
        ak = ak_next;
        g = g_next;
        h = h_next;
        iterations++;
        kp = k;
        for (int i = 0; i < 3; i++) k[i] = h[i][0] / (h[0][0] + r);
        done = iterations >= 2 && settled(k, kp);
      end
      limited = !done;
    endfunction

    // Model of an adaptive or fallback solve: q_a, level and the set
    static function automatic real solve_qa(int c);
      real kf, j, e, qa;
      kf = (k_factor < 0.5) ? 0.5 : (k_factor > 1.0) ? 1.0 : k_factor;
      j = (chans[c].aid_on && chans[c].jerk_held) ? chans[c].aided_jerk : jerk_default;
      e = real'(chans[c].epoch_ms) * 1.0e-3;
      qa = kf * kf * j * j * real'(chans[c].t) * e;
      if (qa < floor_qa) qa = floor_qa;
      return qa;
    endfunction

    static function automatic int solve_level(int c, real qa);
      real y = log2r(qa);
      int up, down;
      if (!chans[c].level_valid) return level_count(y);
      up = level_count(y - hyst);
      down = level_count(y + hyst);
      if (up > chans[c].level) return up;
      if (down < chans[c].level) return down;
      return chans[c].level;
    endfunction

    // A channel whose status has no period stands for a pilot without a secondary code,
    // unless a test marks it as a data component with one-epoch symbols
    static function automatic bit is_pilot(int c, int period);
      return chans[c].pilot || (period < 2 && !chans[c].one_epoch_data);
    endfunction

    static function automatic int fit_interval(real t_real, bit synced, int period, bit pilot);
      int r, p;
      r = $floor(t_real);
      if (r < 1) r = 1;
      if (r > 200) r = 200;
      p = (period < 2) ? 1 : period;
      if (p > 1 && !synced) return 1;
      if (p == 1) return pilot ? r : 1;
      if (r >= p) return p * (r / p);
      for (int d = r; d >= 1; d--) if (p % d == 0) return d;
      return 1;
    endfunction

    // Whether the level check after a change of T moves the level
    static function automatic bit level_moves(int c);
      return solve_level(c, solve_qa(c)) != chans[c].level;
    endfunction

    // Hold test, entry search and FLL tests by the tracking reference model, with the
    // gain unit's registers at their reset values, or the oscillator words set small
    static function automatic gain_ref_pkg::ref_setup_t ref_setup(int c, int cn0_code, bit synced,
                                                                  int period, int order);
      gain_ref_pkg::ref_setup_t rs = gain_ref_pkg::reset_setup();
      rs.band = chans[c].band;
      rs.epoch_ms = chans[c].epoch_ms;
      rs.period = (period < 2) ? 1 : period;
      rs.pilot = is_pilot(c, period);
      rs.synced = synced;
      rs.cn0_code = cn0_code;
      rs.jerk = (chans[c].aid_on && chans[c].jerk_held) ? chans[c].aided_jerk : jerk_default;
      rs.osc = osc;
      if (osc_small) begin
        rs.h0 = '{2.0 ** -113, 2.0 ** -113};
        rs.hm2 = '{0.0, 0.0};
      end
      rs.order = order;
      rs.start_bn = start_bn;
      return rs;
    endfunction

    static function automatic real half_of(int c, int t, bit synced, int period);
      int p = (period < 2) ? 1 : period;
      int segment = (!is_pilot(c, period) && synced && t > p) ? p : t;
      return real'(segment) * real'(chans[c].epoch_ms) * 1.0e-3 / 2.0;
    endfunction

    // FLL-only set without a loop
    static function automatic void no_loop(inout expected_t x);
      x.g = '{default: 0.0};
      x.fll = 0;
    endfunction

    static int fallback_min = 2;
    static real fallback_need = 4.0;
    static int short_halves = 0;
    static bit fl_assist = 0;

    // Fallback set at one FLL half, with the bandwidth that passes the FLL test, and the
    // rule's bandwidth before the test in rule. A limit_th above zero is the spacing at which
    // the test takes its limit.
    static function automatic real fallback_at(int c, inout expected_t x, input int half, int cn0_code,
                                               bit synced, int period, real qa, int row, real l,
                                               output real rule, input real limit_th = 0.0);
      real e = real'(chans[c].epoch_ms) * 1.0e-3;
      real ti, bw;
      real c_lin = 2.0 ** l;
      x.g = '{default: 0.0};
      x.t = fit_interval(real'(2 * half) / real'(chans[c].epoch_ms), synced, period, is_pilot(c, period));
      ti = x.t * e;
      x.spacing = half_of(c, x.t, synced, period);
      x.mode_bits = ModeFll;
      x.pll = 0;
      x.fll = fallback_fll;
      if (fallback_fll == 1) begin
        real b = gain_model_pkg::gain_model::appendix_b(qa, c_lin, ti, chans[c].band ? WaveL5 : WaveL1);
        bw = gain_model_pkg::gain_model::alpha_root(b) / (4.0 * ti);
      end else begin
        bw = 2.0 ** (log2r(rows[row].b3) + rows[row].e3 * l);
      end
      rule = bw;
      bw = gain_ref_pkg::fll_widest(ref_setup(c, cn0_code, synced, period, 2), 0.0, bw, x.spacing,
                                    fallback_fll, limit_th);
      if (cn0_code == 0 || chans[c].absent || bw <= 0.0) no_loop(x);
      else pif(fallback_fll + 2, bw, ti, x.g, 1, ti / x.spacing);
      return bw;
    endfunction

    // Fallback set: halves from the least one up by factors of two until one keeps the
    // lower of Bneed and the rule's bandwidth, then the largest half. The shorter halves
    // take the FLL test's limit at the spacing of the largest half's set.
    static function automatic void fallback_into(int c, inout expected_t x, input int cn0_code, bit synced,
                                                 int period, real qa, int row, real l);
      real rule;
      if (cn0_code != 0 && fallback_min > 0 && fallback_min < fallback_half) begin
        int long_t = fit_interval(real'(2 * fallback_half) / real'(chans[c].epoch_ms), synced, period,
                                  is_pilot(c, period));
        real long_th = half_of(c, long_t, synced, period);
        for (int half = fallback_min; half < fallback_half; half *= 2) begin
          real bw = fallback_at(c, x, half, cn0_code, synced, period, qa, row, l, rule, long_th);
          if (bw > 0.0 && bw >= ((rule < fallback_need) ? rule : fallback_need)) begin
            short_halves++;
            return;
          end
        end
      end
      void'(fallback_at(c, x, fallback_half, cn0_code, synced, period, qa, row, l, rule));
    endfunction

    // FLL assist of a PLL set: forced while a false lock is flagged and fl_assist is
    // set, else the entry or adaptive assist where its test passes
    static function automatic void assist_into(int c, inout expected_t x, input int cn0_code, bit synced,
                                               int period, int row, real l, bit entry);
      real ti = x.t * real'(chans[c].epoch_ms) * 1.0e-3;
      real bw, th;
      int states;
      gain_ref_pkg::ref_setup_t rs = ref_setup(c, cn0_code, synced, period, 2);
      x.spacing = half_of(c, x.t, synced, period);
      x.fll = 0;
      if ((chans[c].false_lock || chans[c].fl_strong) && fl_assist) begin
        int k = $rtoi($floor((real'(cn0_code) / 16.0 - 22.0) / 2.0));
        if (k < 1) k = 1;
        if (k > 7) k = 7;
        states = 1;
        rs.fll_cap = rs.force_cap;

        // Under strong false lock the test takes at least the fallback half, and the
        // gains keep the set's own
        th = x.spacing;
        if (chans[c].fl_strong && real'(fallback_half) * 1.0e-3 > th) th = real'(fallback_half) * 1.0e-3;
        bw = gain_ref_pkg::fll_widest(rs, 0.0, pullin_table[k - 1], th, states);
        if (bw <= 0.0) return;
      end else begin
        if (entry && entry_fll > 0) states = entry_fll;
        else if (x.t > 1) states = (adaptive_fll == 1) ? 1 : 2;
        else return;
        bw = 2.0 ** (log2r(rows[row].b3) + rows[row].e3 * l);
        if (!gain_ref_pkg::assist_passes(rs, 0.0, bw, x.spacing, states)) return;
      end
      pif(states + 2, bw, ti, x.g, 0, ti / x.spacing);
      x.fll = states;
    endfunction

    // The set that the specification gives for a solve, and the channel state
    // after it
    static function automatic expected_t predict(int c, chan_mode_e mode, real cn0_dbhz,
                                                 bit synced, int period, real rel,
                                                 int t_seen = 0);
      expected_t x;
      real e, l, ti, qa, t_s, c_lin;
      int level, row, n, cn0_code;
      bit start_mode, hold_ok;
      gain_ref_pkg::ref_entry_t entry;
      real k[3];
      x = '{rel: rel, t: 1, known: 1, g: '{default: 0.0}, spacing: 0.0, default: 0};
      cn0_code = $rtoi(cn0_dbhz * 16.0 + 0.5);
      e = real'(chans[c].epoch_ms) * 1.0e-3;
      x.spacing = e / 2.0;
      l = real'($rtoi(cn0_dbhz * 16.0 + 0.5)) * log2r(10.0) / 160.0;
      c_lin = 2.0 ** l;
      start_mode = mode == ChanModePllStart || mode == ChanModeReentry;
      if (mode inside {ChanModePullIn, ChanModePllStart, ChanModeAdaptive, ChanModeFallback,
                       ChanModeReentry}) begin
        entry = gain_ref_pkg::entry(ref_setup(c, cn0_code, synced, period, start_pll), 0.0);
      end
      case (mode)
        ChanModePullIn: begin
          real bandwidths[8];
          gain_ref_pkg::ref_fll_t pull;
          bandwidths[0] = pullin_bw;
          for (int i = 1; i < 8; i++) bandwidths[i] = pullin_table[i - 1];
          pull = gain_ref_pkg::pullin_search(ref_setup(c, cn0_code, synced, period, 2), 0.0,
                                             fallback_min, fallback_half, fallback_need, bandwidths,
                                             pullin_fll);
          // Before the first status word the unit knows no period or sync
          if (!chans[c].has_status) begin
            pull.t = 1;
            pull.spacing = e / 2.0;
          end
          x.t = pull.t;
          x.spacing = pull.spacing;
          ti = x.t * e;
          x.mode_bits = ModeFll;
          x.fll = pullin_fll;
          if (cn0_code == 0 || chans[c].absent || pull.bw <= 0.0) no_loop(x);
          else pif(pullin_fll + 2, pull.bw, ti, x.g, 1, ti / x.spacing);
          x.hold_valid = 1;
          x.hold_ok = entry.valid;
        end
        ChanModePllStart, ChanModeAdaptive, ChanModeFallback, ChanModeReentry: begin
          qa = solve_qa(c);
          if (start_mode && qa < entry_qa) qa = entry_qa;
          level = solve_level(c, qa);
          row = 2 * level + osc;
          if (mode == ChanModeFallback) begin
            fallback_into(c, x, cn0_code, synced, period, qa, row, l);
            x.hold_valid = 1;
            x.hold_ok = entry.valid;
          end else begin
            hold_ok = 0;
            if (mode == ChanModeAdaptive) begin
              bit use_kalman = chans[c].kalman;
              real bn_hold;
              n = pll_states;
              if (use_kalman) begin
                t_s = 2.0 ** (log2r(rows[row].b1_kf) - rows[row].mu1_kf * l);
              end else begin
                t_s = 2.0 ** (log2r(rows[row].b1_pif) - rows[row].mu1_pif * l);
              end
              x.t = fit_interval(t_s / e, synced, period, is_pilot(c, period));
              // Within 2^-12 of a whole number either neighbour may result
              if (t_seen != x.t && (t_seen == fit_interval(t_s / e * (1.0 - 2.0 ** -12), synced, period, is_pilot(c, period)) ||
                                    t_seen == fit_interval(t_s / e * (1.0 + 2.0 ** -12), synced, period, is_pilot(c, period)))) begin
                x.t = t_seen;
              end
              ti = x.t * e;
              x.mode_bits = ModePll;
              x.pll = n;
              if (use_kalman) begin
                kalman(n, qa, chans[c].band ? WaveL5 : WaveL1, ti, c_lin, k, x.iterations, x.limited);
                x.g.gc = k[0] * Ts / ti;
                x.g.gf = (n >= 2) ? k[1] * Ts : 0.0;
                x.g.gr = (n >= 3) ? k[2] * Ts * Ts : 0.0;
                x.kalman = 1;
                x.rel = 4.0 * tol + 2.0 ** -10;
                begin
                  real row_bn = 2.0 ** (log2r(rows[row].b2) + rows[row].e2 * l);
                  if (settle_time(1, row_bn) > x.g.settle) x.g.settle = settle_time(1, row_bn);
                end
                if (n >= 3) bn_hold = 0.7845 * ((k[2] / ti) ** (1.0 / 3.0));
                else if (n == 2) bn_hold = 0.53 * $sqrt(k[1] / ti);
                else bn_hold = k[0] / ti / 4.0;
              end else begin
                real bn = 2.0 ** (log2r(rows[row].b2) + rows[row].e2 * l);
                pif(n - 1, bn, ti, x.g, 1);
                bn_hold = x.g.bn;
              end
              hold_ok = gain_ref_pkg::holds(ref_setup(c, cn0_code, synced, period, n), 0.0, ti,
                                            bn_hold);
              x.hold_valid = 1;
              x.hold_ok = hold_ok || entry.valid;
              if (hold_ok) assist_into(c, x, cn0_code, synced, period, row, l, 0);
            end
            if (!hold_ok && entry.valid) begin
              // The entry set, which stands in for an adaptive set that does not hold
              x.g = '{default: 0.0};
              x.kalman = 0;
              x.rel = rel;
              x.t = entry.t;
              ti = x.t * e;
              x.mode_bits = ModePll;
              x.pll = start_pll;
              pif(start_pll - 1, entry.bn, ti, x.g, 1);
              assist_into(c, x, cn0_code, synced, period, row, l, 1);
            end else if (!hold_ok) begin
              x.kalman = 0;
              x.rel = rel;
              fallback_into(c, x, cn0_code, synced, period, qa, row, l);
            end
            // While the signal is absent a PLL set keeps its forms with every gain zero
            if (chans[c].absent && x.pll > 0) begin
              x.g.gc = 0.0;
              x.g.gf = 0.0;
              x.g.gr = 0.0;
              x.g.hf = 0.0;
              x.g.hr = 0.0;
            end
          end
          chans[c].level = level;
          chans[c].level_valid = 1;
        end
        default: x.known = 0;
      endcase
      chans[c].t = x.t;
      return x;
    endfunction

  endclass

  // Table III (PIF and Kalman columns) and Table V coefficients of the
  // adaptive paper, levels q_a = 0, 0.1, 1, 10, 100, 1000
  task automatic program_tables();
    real t3[12][6] = '{
        '{0.257, 0.559, 0.272, 0.567, 1.191, 0.288},
        '{0.700, 0.583, 0.719, 0.588, 0.313, 0.258},
        '{0.166, 0.527, 0.247, 0.555, 1.677, 0.278},
        '{0.190, 0.487, 0.279, 0.526, 1.981, 0.179},
        '{0.140, 0.501, 0.211, 0.537, 2.212, 0.251},
        '{0.140, 0.473, 0.213, 0.514, 2.858, 0.181},
        '{0.103, 0.467, 0.163, 0.511, 3.597, 0.213},
        '{0.104, 0.459, 0.163, 0.502, 4.110, 0.183},
        '{0.076, 0.448, 0.121, 0.492, 5.662, 0.193},
        '{0.074, 0.438, 0.124, 0.493, 5.910, 0.184},
        '{0.052, 0.416, 0.092, 0.482, 8.271, 0.191},
        '{0.052, 0.415, 0.090, 0.473, 8.433, 0.187}
    };
    real t5[12][2] = '{
        '{0.133, 0.314}, '{0.167, 0.264}, '{0.133, 0.314}, '{0.167, 0.264},
        '{0.246, 0.279}, '{0.263, 0.264}, '{0.420, 0.264}, '{0.659, 0.265},
        '{0.420, 0.264}, '{0.659, 0.265}, '{1.049, 0.264}, '{1.049, 0.264}
    };
    for (int r = 0; r < 12; r++) begin
      gain_model::rows[r] = '{t3[r][0], t3[r][1], t3[r][2], t3[r][3], t3[r][4], t3[r][5], t5[r][0], t5[r][1]};
      reg_write(20'h05100 + 20'(r * 32 + 0), real_word(gain_model::rows[r].b1_pif));
      reg_write(20'h05100 + 20'(r * 32 + 4), slope_word(gain_model::rows[r].mu1_pif));
      reg_write(20'h05100 + 20'(r * 32 + 8), real_word(gain_model::rows[r].b1_kf));
      reg_write(20'h05100 + 20'(r * 32 + 12), slope_word(gain_model::rows[r].mu1_kf));
      reg_write(20'h05100 + 20'(r * 32 + 16), real_word(gain_model::rows[r].b2));
      reg_write(20'h05100 + 20'(r * 32 + 20), slope_word(gain_model::rows[r].e2));
      reg_write(20'h05100 + 20'(r * 32 + 24), real_word(gain_model::rows[r].b3));
      reg_write(20'h05100 + 20'(r * 32 + 28), slope_word(gain_model::rows[r].e3));
      // The model uses the values as the registers hold them
      gain_model::rows[r].b1_pif = word_real(real_word(gain_model::rows[r].b1_pif));
      gain_model::rows[r].b1_kf = word_real(real_word(gain_model::rows[r].b1_kf));
      gain_model::rows[r].b2 = word_real(real_word(gain_model::rows[r].b2));
      gain_model::rows[r].b3 = word_real(real_word(gain_model::rows[r].b3));
      gain_model::rows[r].mu1_pif = real'($signed(slope_word(gain_model::rows[r].mu1_pif)[15:0])) / 4096.0;
      gain_model::rows[r].mu1_kf = real'($signed(slope_word(gain_model::rows[r].mu1_kf)[15:0])) / 4096.0;
      gain_model::rows[r].e2 = real'($signed(slope_word(gain_model::rows[r].e2)[15:0])) / 4096.0;
      gain_model::rows[r].e3 = real'($signed(slope_word(gain_model::rows[r].e3)[15:0])) / 4096.0;
    end
    gain_model::bounds = '{-1276.0 / 256.0, -425.0 / 256.0, 425.0 / 256.0, 1276.0 / 256.0, 2126.0 / 256.0};
  endtask

  task automatic write_ctrl();
    reg_write(20'h05000, {2'(gain_model::entry_fll), 1'b0, gain_model::start_kalman, 2'd0, 2'(gain_model::start_pll), 2'd0, 2'(gain_model::pullin_fll), 2'd0,
                          2'(gain_model::adaptive_fll), 2'd0,
                          2'(gain_model::fallback_fll),
                          2'd0, 2'(gain_model::start_fll), 2'd0, 2'(gain_model::pll_states), 2'd0,
                          1'(gain_model::osc), 1'b1});
  endtask

  task automatic load_corr_table();
    int fd;
    string line;
    int row;
    real x, v0, v1, v2, v3, v4;
    fd = $fopen("dv/gain/pif_table.csv", "r");
    check(fd != 0, "cannot open dv/gain/pif_table.csv");
    row = 0;
    while (fd != 0 && $fgets(line, fd) > 0) begin
      if ($sscanf(line, "%f,%f,%f,%f,%f,%f", x, v0, v1, v2, v3, v4) == 6) begin
        gain_model::corr_table[row] = '{v0, v1, v2, v3, v4};
        row++;
      end
    end
    if (fd != 0) $fclose(fd);
    check(row == 61, $sformatf("PIF table has %0d gain_model::rows", row));
  endtask

  // Channel commands and status words
  task automatic start_channel(int c, int gen, int band);
    @(negedge clk);
    cmd = '0;
    cmd.op = CmdStart;
    cmd.chan = chan_t'(c);
    cmd.gen = gen_t'(gen);
    cmd.track.band = band_e'(band);
    cmd_valid = 1'b1;
    @(negedge clk);
    cmd_valid = 1'b0;
    gain_model::chans[c].gen = gen;
    gain_model::chans[c].active = 1;
    gain_model::chans[c].t = 1;
    gain_model::chans[c].level_valid = 0;
    gain_model::chans[c].jerk_held = 0;
    gain_model::chans[c].band = band;
    gain_model::chans[c].has_status = 0;
  endtask

  task automatic stop_channel(int c, int gen);
    @(negedge clk);
    cmd = '0;
    cmd.op = CmdStop;
    cmd.chan = chan_t'(c);
    cmd.gen = gen_t'(gen);
    cmd_valid = 1'b1;
    @(negedge clk);
    cmd_valid = 1'b0;
    gain_model::chans[c].gen = gen;
    gain_model::chans[c].active = 0;
  endtask

  task automatic send_status(int c, chan_mode_e mode, real cn0_dbhz, bit synced, int period,
                             bit restart = 0, bit absent = 0, bit false_lock = 0, bit fl_strong = 0);
    @(negedge clk);
    status = '0;
    status.chan = chan_t'(c);
    status.gen = gen_t'(gain_model::chans[c].gen);
    status.mode = mode;
    status.restart = restart;
    status.cn0 = Cn0W'($rtoi(cn0_dbhz * 16.0 + 0.5));
    status.synced = synced;
    status.period = PeriodW'(period);
    status.aid_on = gain_model::chans[c].aid_on;
    status.pilot = gain_model::is_pilot(c, period);
    status.absent = absent;
    status.false_lock = false_lock;
    status.fl_strong = fl_strong;
    gain_model::chans[c].absent = absent;
    gain_model::chans[c].false_lock = false_lock;
    gain_model::chans[c].fl_strong = fl_strong;
    gain_model::chans[c].has_status = 1;
    status_valid = 1'b1;
    @(negedge clk);
    status_valid = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  // Results
  gain_result_t results[$];

  int sent[NumChannels];

  always @(posedge clk) begin
    if (rst_n && result_valid && result_ready) begin
      results.push_back(result);
      sent[result.chan] <= sent[result.chan] + 1;
    end
  end

  always @(negedge clk) begin
    result_ready <= ($urandom_range(1, 100) <= ready_percent);
  end

  task automatic wait_idle(int limit_cycles = 2000000);
    logic [31:0] status_word;
    int waited = 0;
    repeat (8) @(negedge clk);
    while (waited < limit_cycles) begin
      if (!result_valid && dut.seq_idle && dut.req_q == '0 && !dut.pick_valid_q) break;
      @(negedge clk);
      waited++;
    end
    check(waited < limit_cycles, "unit did not go idle");
    repeat (4) @(negedge clk);
  endtask

  task automatic take_result(int c, output gain_result_t r, output bit found);
    found = 0;
    foreach (results[i]) begin
      if (int'(results[i].chan) == c) begin
        r = results[i];
        results.delete(i);
        found = 1;
        return;
      end
    end
  endtask

  // Compares one gain with the model, relative
  function automatic void compare_gain(string name, gain_t got, real want, real rel);
    real value = gain_value(got);
    if (want == 0.0) begin
      check(got.mant == '0, $sformatf("%s: got %g, want zero", name, value));
    end else begin
      check(gain_model::absr(value / want - 1.0) <= rel + 1.0 / 32768.0,
            $sformatf("%s: got %g, want %g (%.3g%%)", name, value, want,
                      100.0 * (value / want - 1.0)));
    end
  endfunction

  function automatic void compare_set(int c, gain_result_t r, chan_mode_e mode, int t,
                                      int mode_bits, int pll, int fll, model_gains_t g, real rel);
    check(int'(r.gen) == gain_model::chans[c].gen, $sformatf("channel %0d: generation %0d", c, r.gen));
    check(r.mode == mode, $sformatf("channel %0d: mode %0d, want %0d", c, r.mode, mode));
    check(int'(r.set.t) == t, $sformatf("channel %0d: T %0d, want %0d", c, r.set.t, t));
    check(int'(r.set.mode) == mode_bits, $sformatf("channel %0d: loop mode %0d", c, r.set.mode));
    check(int'(r.set.pll_states) == pll, $sformatf("channel %0d: PLL states %0d, want %0d", c,
                                                   r.set.pll_states, pll));
    check(int'(r.set.fll_states) == fll, $sformatf("channel %0d: FLL states %0d, want %0d", c,
                                                   r.set.fll_states, fll));
    check(r.set.enable == 1'b1, "loop enable");
    compare_gain($sformatf("ch %0d Gc", c), r.set.gc, g.gc, rel);
    compare_gain($sformatf("ch %0d Gf", c), r.set.gf, g.gf, rel);
    compare_gain($sformatf("ch %0d Gr", c), r.set.gr, g.gr, rel);
    compare_gain($sformatf("ch %0d Hf", c), r.set.hf, g.hf, rel);
    compare_gain($sformatf("ch %0d Hr", c), r.set.hr, g.hr, rel);
    begin
      real settle_want = (g.settle > 65535.0) ? 65535.0 : g.settle;
      check(gain_model::absr(real'(r.set.settle) - settle_want) <= 1.0 + settle_want * 2.0 ** -10,
            $sformatf("channel %0d: settle %0d ms, want %.2f", c, r.set.settle, settle_want));
    end
    if (g.bn == 0.0) check(r.bn == '0, "bn zero");
    else check(gain_model::absr(real'(r.bn) / 256.0 - g.bn) <= g.bn * 2.0 ** -10 + 1.0 / 256.0,
               $sformatf("channel %0d: bn %g, want %g", c, real'(r.bn) / 256.0, g.bn));
  endfunction

  // The hold result that came with a channel's set
  function automatic void check_hold(int c, expected_t x);
    bit seen = 0;
    bit ok = 0;
    // Results of an ended generation may still leave the unit, and are dropped by it
    for (int i = holds.size() - 1; i >= 0; i--) begin
      if (int'(holds[i].chan) == c && int'(holds[i].gen) != gain_model::chans[c].gen) holds.delete(i);
    end
    foreach (holds[i]) begin
      if (int'(holds[i].chan) == c) begin
        seen = 1;
        ok = holds[i].ok;
        holds.delete(i);
        break;
      end
    end
    check(seen == x.hold_valid, $sformatf("channel %0d: hold result %0b, want %0b", c, seen,
                                          x.hold_valid));
    if (seen && x.hold_valid) begin
      check(ok == x.hold_ok, $sformatf("channel %0d: hold ok %0b, want %0b", c, ok, x.hold_ok));
    end
  endfunction

  // Checks the next set of a channel against the model of its mode. An
  // adaptive set that changes T queues a level check, which sends a further
  // set only when the level moves, and a set from a level check queues none.
  int model_sets = 0;
  gain_result_t last_result;

  task automatic expect_set(int c, chan_mode_e mode, real cn0_dbhz, bit synced, int period,
                            real rel = 2.0 ** -10);
    gain_result_t r;
    bit found, again, from_check;
    expected_t x;
    int t_before;
    from_check = 0;
    do begin
      again = 0;
      t_before = gain_model::chans[c].t;
      wait_idle();
      take_result(c, r, found);
      check(found, $sformatf("channel %0d: no set in mode %0d", c, mode));
      if (!found) return;
      model_sets++;
      last_result = r;
      x = gain_model::predict(c, mode, cn0_dbhz, synced, period, rel, int'(r.set.t));
      check(x.known, "no model for the mode");
      compare_set(c, r, mode, x.t, x.mode_bits, x.pll, x.fll, x.g, x.rel);
      check_hold(c, x);
      if (x.kalman) begin
        check(r.limit == x.limited, $sformatf("channel %0d: limit flag %0d, model %0d after %0d",
                                              c, r.limit, x.limited, x.iterations));
      end
      log_set(c, r, x);
      if (mode == ChanModeAdaptive && x.t != t_before && !from_check) begin
        again = gain_model::level_moves(c);
        from_check = 1;
        if (!again) begin
          wait_idle();
          take_result(c, r, found);
          check(!found, $sformatf("channel %0d: a set from a level check that kept the level", c));
        end
      end
    end while (again);
  endtask

  // Gain sets for the noise bandwidth check, in its input format
  function automatic void log_set(int c, gain_result_t r, expected_t x);
    int fd;
    real ti, pll_bn;
    if (gain_file == "" || r.set.enable == 1'b0) return;
    fd = $fopen(gain_file, "a");
    if (fd == 0) return;
    ti = real'(r.set.t) * real'(gain_model::chans[c].epoch_ms) * 1.0e-3;
    pll_bn = (r.set.mode == ModePll) ? real'(r.bn) / 256.0 : 0.0;
    $fwrite(fd, "%s %0d %0d %0d %0d 0 %.9e %.9e %.6f %.6f 0.0 %0d 0.5", test_name, c,
            r.set.mode, r.set.pll_states, r.set.fll_states, ti, x.spacing, pll_bn, x.g.fbw,
            r.set.t);
    $fwrite(fd, " %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d 0 0 0 0\n", r.set.gc.mant,
            r.set.gc.expo, r.set.gf.mant, r.set.gf.expo, r.set.gr.mant, r.set.gr.expo,
            r.set.hf.mant, r.set.hf.expo, r.set.hr.mant, r.set.hr.expo);
    $fclose(fd);
  endfunction

  task automatic setup(int c, int gen, bit kalman_gains = 0, int epoch_ms = 1, int band = 0);
    gain_model::chans[c].kalman = kalman_gains;
    gain_model::chans[c].epoch_ms = epoch_ms;
    gain_model::chans[c].aid_on = 0;
    reg_write(chan_addr(c, 0), {20'd0, 4'(epoch_ms), 6'd0, kalman_gains, 1'b0});
    start_channel(c, gen, band);
  endtask


  // Start-up, pull-in and fallback registers back to the values the other tests use
  task automatic restore_start_regs();
    gain_model::pullin_fll = 2;
    gain_model::start_fll = 2;
    gain_model::start_pll = 3;
    gain_model::start_kalman = 0;
    gain_model::entry_fll = 0;
    gain_model::entry_qa = 0.0;
    reg_write(20'h05094, 0);
    gain_model::start_cn0 = 560;
    gain_model::fallback_fll = 2;
    gain_model::fallback_half = 10;
    write_ctrl();
    reg_write(20'h0508C, 32'd560);
    reg_write(20'h05090, 32'd10);
  endtask

  // Bandwidth register of a one-state FLL solve, as the datapath writes it
  gfloat_t fll_alpha_word = '0;

  // The first write of a solve, before the FLL test narrows it
  bit fll_alpha_taken = 0;

  always @(posedge clk) begin
    if (dut.u_seq.start_i && dut.u_seq.idle_o) fll_alpha_taken <= 0;
    if (dut.u_seq.wb_valid && dut.u_seq.wb_dst == lgn_gain_ucode_pkg::RegB &&
        dut.u_seq.ctx_q.mode == ChanModeFallback && !fll_alpha_taken) begin
      fll_alpha_word <= dut.u_seq.wb_value;
      fll_alpha_taken <= 1;
    end
  end

  function automatic real float_value(gfloat_t f);
    int expo;
    real mag;
    expo = int'(f.expo);
    mag = real'(f.mant) * (2.0 ** expo);
    return f.sign ? -mag : mag;
  endfunction

  // alpha of the one-state FLL over the whole range of b that the registers and the
  // status reach: q_a from the floor of 2^-24 to the largest floor, C/N0 codes 0, 35 and
  // 63.9 dB-Hz, and intervals from 1 ms to 34 epochs of 15 ms. The datapath's bandwidth
  // before the PIF clamp, times 4 Ti, is compared with a bisection root of the quartic.
  task automatic test_alpha();
    int codes[3] = '{0, 560, 1023};
    int epochs[3] = '{1, 1, 15};
    int halves[3] = '{0, 10, 255};
    int bands[3] = '{1, 0, 0};
    real worst = 0.0;
    real b_low = 1.0e300;
    real b_high = 0.0;
    real worst_b = 0.0;
    int solves = 0;
    gain_model::fallback_fll = 1;
    write_ctrl();
    // One half per solve, so the datapath's first bandwidth is that of the set
    gain_model::fallback_min = 255;
    reg_write(20'h0503C, 32'h40FF);
    for (int k = 0; k < 3; k++) begin
      gain_result_t r;
      bit found;
      // A pilot of period 1, so that T follows the fallback half
      gain_model::chans[k].pilot = 1;
      setup(k, 1, 0, epochs[k], bands[k]);
      wait_idle();
      results.delete();
      holds.delete();
      reg_write(20'h05090, 32'(halves[k]));
      for (int e = -24; e <= 142; e++) begin
        real ti, b, want, got, error_value, qa;
        reg_write(20'h05010, {8'd0, 8'(e - 15), 16'h8000});
        send_status(k, ChanModeFallback, real'(codes[k]) / 16.0, 0, 1, 1);
        wait_idle();
        take_result(k, r, found);
        check(found, $sformatf("channel %0d: no fallback set at a floor of 2^%0d", k, e));
        if (!found) continue;
        results.delete();
        holds.delete();
        ti = real'(r.set.t) * real'(epochs[k]) * 1.0e-3;
        qa = 2.0 ** e;
        b = gain_model_pkg::gain_model::appendix_b(qa, 2.0 ** (real'(codes[k]) * gain_model::log2r(10.0) / 160.0),
                                                   ti, bands[k] ? WaveL5 : WaveL1);
        want = gain_model_pkg::gain_model::alpha_root(b);
        got = float_value(fll_alpha_word) * 4.0 * ti;
        error_value = gain_model::absr(got / want - 1.0);
        check(error_value <= 2.0 ** -14,
              $sformatf("alpha %.9g, root %.9g at b = %g (%.3g)", got, want, b, error_value));
        if (error_value > worst) begin
          worst = error_value;
          worst_b = b;
        end
        if (b < b_low) b_low = b;
        if (b > b_high) b_high = b;
        solves++;
      end
    end
    for (int k = 0; k < 3; k++) gain_model::chans[k].pilot = 0;
    gain_model::fallback_min = 2;
    reg_write(20'h0503C, 32'h4002);
    check(b_low < 2.0 ** -80 && b_high > 2.0 ** 160, "sweep spans b from below 2^-80 to above 2^160");
    $display("alpha: %0d solves, b from %g to %g (log2 %.1f to %.1f), worst relative error %.3g at b = %g",
             solves, b_low, b_high, gain_model::log2r(b_low), gain_model::log2r(b_high), worst, worst_b);
    restore_start_regs();
  endtask

  // Pull-in bandwidth from the C/N0 bins at their edges, after the FLL test, and no loop
  // without a C/N0
  task automatic test_pullin();
    real cn0s[13] = '{0.0, 10.0, 24.0, 25.9375, 26.0, 27.9375, 28.0, 30.0, 32.5, 34.0, 35.9375, 36.0, 50.0};
    setup(4, 3);
    wait_idle();
    results.delete();
    holds.delete();
    gain_model::pullin_bw = 6.0;
    reg_write(20'h05020, 32'(6 * 256));
    for (int i = 0; i < 7; i++) begin
      gain_model::pullin_table[i] = 3.0 + 2.0 * real'(i);
      reg_write(20'h05070 + 20'(4 * i), 32'($rtoi(gain_model::pullin_table[i] * 256.0)));
    end
    for (int fll = 1; fll <= 2; fll++) begin
      gain_model::pullin_fll = fll;
      gain_model::start_fll = fll;
      write_ctrl();
      foreach (cn0s[i]) begin
        send_status(4, ChanModePullIn, cn0s[i], 0, 20, 1);
        expect_set(4, ChanModePullIn, cn0s[i], 0, 20);
      end
    end

    // After sync the pull-in T follows the fallback rule at GAIN_FALLBACK_HALF, on a data
    // component of 1 ms epochs and a pilot of 4 ms epochs with a period of 25
    gain_model::chans[5].pilot = 1;
    setup(5, 3, 0, 4, 1);
    expect_set(5, ChanModePullIn, 0.0, 0, 25);
    for (int half = 10; half >= 5; half -= 5) begin
      gain_model::fallback_half = half;
      reg_write(20'h05090, 32'(half));
      foreach (cn0s[i]) begin
        send_status(4, ChanModePullIn, cn0s[i], 1, 20, 1);
        expect_set(4, ChanModePullIn, cn0s[i], 1, 20);
        send_status(5, ChanModePullIn, cn0s[i], 1, 25, 1);
        expect_set(5, ChanModePullIn, cn0s[i], 1, 25);
      end
    end
    gain_model::chans[5].pilot = 0;
    restore_start_regs();
  endtask

  // Entry sets of start-up and re-entry solves, with an entry_fll of 0, 1 and 2, a
  // raised q_a, and adaptive solves after them. The entry set is always PIF.
  task automatic test_startup();
    real cn0s[6] = '{25.0, 30.0, 34.9375, 35.0, 40.0, 45.0};
    program_tables();
    for (int variant = 0; variant < 4; variant++) begin
      gain_model::start_pll = (variant == 1) ? 2 : 3;
      gain_model::entry_fll = (variant == 1) ? 2 : (variant == 2) ? 1 : 0;
      gain_model::entry_qa = (variant == 0) ? 0.0 : (variant == 1) ? 2.0 : 3621.0;
      reg_write(20'h05094, real_word(gain_model::entry_qa));
      gain_model::entry_qa = word_real(real_word(gain_model::entry_qa));
      write_ctrl();
      setup(8 + variant, 1, 0, (variant == 1) ? 4 : 1, variant % 2);
      expect_set(8 + variant, ChanModePullIn, 0.0, 0, 1);
      foreach (cn0s[i]) begin
        send_status(8 + variant, ChanModePllStart, cn0s[i], 0, 20);
        expect_set(8 + variant, ChanModePllStart, cn0s[i], 0, 20);
        send_status(8 + variant, ChanModeReentry, cn0s[i], i % 2, 20);
        expect_set(8 + variant, ChanModeReentry, cn0s[i], i % 2, 20);
        send_status(8 + variant, ChanModeAdaptive, cn0s[i], i % 2, 20);
        expect_set(8 + variant, ChanModeAdaptive, cn0s[i], i % 2, 20);
      end
    end
    restore_start_regs();
  endtask

  // Fallback T fitted to the period up to twice the largest half, for data and pilot
  // components on 1 and 4 ms epochs, before and after sync, with both FLL forms, and
  // the sets that a shorter half gives
  task automatic test_fallback();
    int halves[5] = '{0, 2, 10, 20, 255};
    int short_before = gain_model::short_halves;
    program_tables();
    for (int fll = 1; fll <= 2; fll++) begin
      gain_model::fallback_fll = fll;
      write_ctrl();
      for (int h = 0; h < 5; h++) begin
        gain_model::fallback_half = halves[h];
        reg_write(20'h05090, 32'(halves[h]));
        for (int kind = 0; kind < 4; kind++) begin
          int c = 12 + kind;
          int period = (kind == 0) ? 20 : (kind == 1) ? 25 : (kind == 2) ? 20 : 1;
          gain_model::chans[c].pilot = kind == 1 || kind == 2;
          setup(c, h + 1, 0, (kind == 1) ? 4 : 1, kind % 2);
          expect_set(c, ChanModePullIn, 0.0, 0, period);
          send_status(c, ChanModeFallback, 38.0, 0, period);
          expect_set(c, ChanModeFallback, 38.0, 0, period);
          send_status(c, ChanModeFallback, 38.0, 1, period);
          expect_set(c, ChanModeFallback, 38.0, 1, period);
          send_status(c, ChanModeFallback, 27.0, 1, period);
          expect_set(c, ChanModeFallback, 27.0, 1, period);
          send_status(c, ChanModeFallback, 52.0, 1, period);
          expect_set(c, ChanModeFallback, 52.0, 1, period);
        end
      end
    end
    $display("fallback: %0d sets from a half below GAIN_FALLBACK_HALF",
             gain_model::short_halves - short_before);
    check(gain_model::short_halves > short_before, "some fallback sets take a shorter half");
    restore_start_regs();
  endtask

  // A status word and the set it gives, whose T and bn were also worked out by hand from the
  // specification
  task automatic status_half(int c, chan_mode_e mode, real cn0_dbhz, bit synced, int period, int t,
                             real bn);
    send_status(c, mode, cn0_dbhz, synced, period);
    expect_set(c, mode, cn0_dbhz, synced, period);
    check(int'(last_result.set.t) == t, $sformatf("channel %0d at %.2f dB-Hz: T %0d, want %0d", c,
                                                  cn0_dbhz, last_result.set.t, t));
    check(gain_model::absr(real'(last_result.bn) / 256.0 - bn) <= 0.005 * bn + 1.0 / 256.0,
          $sformatf("channel %0d at %.2f dB-Hz: bn %g, want %g", c, cn0_dbhz,
                    real'(last_result.bn) / 256.0, bn));
  endtask

  task automatic start_half(int c, int period);
    setup(c, 1);
    expect_set(c, ChanModePullIn, 0.0, 0, period);
  endtask

  // Fallback halves on GPS C/A (1 ms epochs, bits of 20) at the reset registers. The
  // shorter halves need the lower of Bneed and the rule's bandwidth, and their FLL test takes
  // the limit of the 10 ms halves, 2.507 Hz, so the q_a floor row's 2.4 Hz at 40 dB-Hz first
  // passes on 5 ms halves.
  task automatic test_fallback_need();
    start_half(16, 20);
    status_half(16, ChanModeFallback, 40.0, 1, 20, 10, 2.398);
    status_half(16, ChanModeFallback, 42.0, 1, 20, 5, 2.771);
    status_half(16, ChanModeFallback, 45.0, 1, 20, 4, 3.442);

    // Every shorter half fails at 25 dB-Hz
    status_half(16, ChanModeFallback, 25.0, 1, 20, 20, 0.649);

    // Before sync every half gives one epoch, and the limit is that of 0.5 ms halves
    status_half(16, ChanModeFallback, 40.0, 0, 20, 1, 1.918);

    // Row 6 (q_a floor of 10) gives 4.78 Hz, above Bneed, which the 2 ms and 2.5 ms halves
    // only keep on their own limit
    gain_model::floor_qa = word_real(real_word(10.0));
    reg_write(20'h05010, real_word(10.0));
    start_half(17, 20);
    status_half(17, ChanModeFallback, 40.0, 1, 20, 10, 4.778);
    gain_model::floor_qa = word_real(real_word(0.01));
    reg_write(20'h05010, real_word(0.01));

    // The one-state rule's bandwidth is the Appendix A optimum of each half, 0.0028 Hz on
    // 2 ms halves at 22 dB-Hz, which the first half keeps. bn is the clamp 2^-10 / Ti.
    gain_model::fallback_fll = 1;
    write_ctrl();
    start_half(18, 20);
    status_half(18, ChanModeFallback, 22.0, 1, 20, 4, 0.2441);
    status_half(18, ChanModeFallback, 40.0, 1, 20, 4, 0.2441);
    restore_start_regs();
  endtask

  // Pull-in halves at the reset registers. Each half takes the FLL test on its own spacing and
  // must keep Bneed itself.
  task automatic test_pullin_half();
    start_half(20, 20);
    status_half(20, ChanModePullIn, 40.0, 0, 20, 1, 2.013);
    status_half(20, ChanModePullIn, 40.0, 1, 20, 4, 12.0);
    status_half(20, ChanModePullIn, 35.0, 1, 20, 4, 7.68);
    status_half(20, ChanModePullIn, 30.0, 1, 20, 20, 2.517);
    status_half(20, ChanModePullIn, 25.0, 1, 20, 20, 0.671);

    // A pilot without a period searches without sync
    gain_model::chans[21].pilot = 1;
    start_half(21, 1);
    status_half(21, ChanModePullIn, 40.0, 0, 1, 4, 12.0);
    gain_model::chans[21].pilot = 0;

    // A table of 3 Hz keeps its bandwidth on 2 ms halves, but the need stays at Bneed
    for (int i = 0; i < 7; i++) begin
      gain_model::pullin_table[i] = 3.0;
      reg_write(20'h05070 + 20'(4 * i), 32'(3 * 256));
    end
    status_half(20, ChanModePullIn, 40.0, 1, 20, 20, 3.0);

    // With Bneed at 3 Hz and Hmin at 4 ms the first half keeps it, which gives T = 5
    gain_model::fallback_min = 4;
    gain_model::fallback_need = 3.0;
    reg_write(20'h0503C, 32'h3004);
    status_half(20, ChanModePullIn, 41.0, 1, 20, 5, 3.0);
    gain_model::fallback_min = 2;
    gain_model::fallback_need = 4.0;
    reg_write(20'h0503C, 32'h4002);
    for (int i = 0; i < 7; i++) begin
      gain_model::pullin_table[i] = (i == 0) ? 4.0 : (i == 1) ? 8.0 : 12.0;
      reg_write(20'h05070 + 20'(4 * i), 32'($rtoi(gain_model::pullin_table[i] * 256.0)));
    end
    restore_start_regs();
  endtask

  // Tests
  task automatic test_modes();
    setup(3, 5);
    expect_set(3, ChanModePullIn, 0.0, 0, 20);
    send_status(3, ChanModePllStart, 38.0, 0, 20, 1);
    expect_set(3, ChanModePllStart, 38.0, 0, 20);
    send_status(3, ChanModeAdaptive, 30.0, 1, 20);
    expect_set(3, ChanModeAdaptive, 30.0, 1, 20);
    send_status(3, ChanModeAdaptive, 24.0, 1, 20);
    expect_set(3, ChanModeAdaptive, 24.0, 1, 20);
    send_status(3, ChanModeFallback, 22.0, 1, 20);
    expect_set(3, ChanModeFallback, 22.0, 1, 20);
    gain_model::fallback_fll = 1;
    write_ctrl();
    send_status(3, ChanModeAdaptive, 22.0, 1, 20);
    expect_set(3, ChanModeAdaptive, 22.0, 1, 20);
    send_status(3, ChanModeFallback, 21.0, 1, 20);
    expect_set(3, ChanModeFallback, 21.0, 1, 20);
    gain_model::fallback_fll = 2;
    write_ctrl();

    // Two-state and one-state PLLs on a 4 ms epoch
    setup(9, 2, 0, 4, 1);
    expect_set(9, ChanModePullIn, 0.0, 0, 25);
    for (int n = 1; n <= 2; n++) begin
      gain_model::pll_states = n;
      write_ctrl();
      send_status(9, ChanModeAdaptive, 35.0 + n, 1, 25);
      expect_set(9, ChanModeAdaptive, 35.0 + n, 1, 25);
    end
    gain_model::pll_states = 3;
    write_ctrl();

    // A Kalman channel whose first q_a lies just above a level boundary, within
    // the hysteresis: q_a = 61.3^2 1 ms = 3.76, log2 1.91, boundary 1.66
    gain_model::jerk_default = real'($rtoi(61.3 * 256.0)) / 256.0;
    reg_write(20'h0500C, 32'($rtoi(61.3 * 256.0)));
    // Pilots of period 1, so that T follows the adaptive rule
    gain_model::chans[21].pilot = 1;
    gain_model::chans[22].pilot = 1;
    setup(21, 2, 1);
    expect_set(21, ChanModePullIn, 0.0, 0, 1);
    send_status(21, ChanModePllStart, 38.0, 1, 1, 1);
    expect_set(21, ChanModePllStart, 38.0, 1, 1);
    // The entry set takes the level from q_a without hysteresis, the first of the channel
    begin
      logic [31:0] word;
      reg_read(chan_addr(21, 4), word);
      check(int'(word[14:12]) == gain_model::chans[21].level,
            $sformatf("first level %0d, model %0d", word[14:12], gain_model::chans[21].level));
    end
    send_status(21, ChanModeAdaptive, 35.0, 1, 1);
    expect_set(21, ChanModeAdaptive, 35.0, 1, 1);
    send_status(21, ChanModeAdaptive, 33.0, 1, 1);
    expect_set(21, ChanModeAdaptive, 33.0, 1, 1);
    setup(22, 2, 0);
    expect_set(22, ChanModePullIn, 0.0, 0, 1);
    send_status(22, ChanModePllStart, 38.0, 1, 1, 1);
    expect_set(22, ChanModePllStart, 38.0, 1, 1);
    send_status(22, ChanModeAdaptive, 35.0, 1, 1);
    expect_set(22, ChanModeAdaptive, 35.0, 1, 1);
    check(gain_model::chans[22].level == 3, $sformatf("model level %0d, want 3", gain_model::chans[22].level));
    gain_model::chans[21].pilot = 0;
    gain_model::chans[22].pilot = 0;
    gain_model::jerk_default = 0.0;
    reg_write(20'h0500C, 0);

    // Lost: the open-loop set
    begin
      gain_result_t r;
      bit found;
      send_status(3, ChanModeLost, 15.0, 1, 20);
      wait_idle();
      take_result(3, r, found);
      check(found && r.set == OpenLoopSet && r.mode == ChanModeLost, "open-loop set when lost");
    end
  endtask

  task automatic test_kalman();
    // Pilots of period 1, so that T follows the adaptive rule
    for (int c = 11; c <= 14; c++) gain_model::chans[c].pilot = 1;
    for (int n = 3; n >= 1; n--) begin
      int c = 10 + n;
      gain_model::pll_states = n;
      write_ctrl();
      setup(c, 1, 1);
      expect_set(c, ChanModePullIn, 0.0, 0, 1);
      send_status(c, ChanModeAdaptive, 40.0, 1, 1);
      expect_set(c, ChanModeAdaptive, 40.0, 1, 1);
      send_status(c, ChanModeAdaptive, 36.0, 1, 1);
      expect_set(c, ChanModeAdaptive, 36.0, 1, 1);
    end

    // A one-state set is hold-tested at K1 / (4 Ti), a bandwidth so narrow that
    // it fails on the oscillator terms at every C/N0 with the reset words. With
    // h0 at 2^-113 and h-2 at zero it holds, but the oscillator term still
    // fails a bandwidth far below it.
    for (int o = 0; o < 2; o++) begin
      reg_write(20'h05098 + 20'(8 * o), 32'h0080_8000);
      reg_write(20'h0509C + 20'(8 * o), 0);
    end
    gain_model::osc_small = 1;
    setup(14, 2, 1);
    expect_set(14, ChanModePullIn, 0.0, 0, 1);
    for (int cn = 45; cn >= 30; cn -= 5) begin
      send_status(14, ChanModeAdaptive, real'(cn), 1, 1);
      expect_set(14, ChanModeAdaptive, real'(cn), 1, 1);
    end
    gain_model::osc_small = 0;
    reg_write(20'h05098, 32'h00AB_971E);
    reg_write(20'h0509C, 32'h00AF_BCE5);
    reg_write(20'h050A0, 32'h00B1_971E);
    reg_write(20'h050A4, 32'h00A6_CFEF);
    gain_model::pll_states = 3;
    write_ctrl();
    for (int c = 11; c <= 14; c++) gain_model::chans[c].pilot = 0;
  endtask

  // T fitted to the period, held at one epoch before sync
  task automatic test_quantize();
    int periods[5] = '{20, 25, 10, 100, 7};
    setup(20, 3);
    expect_set(20, ChanModePullIn, 0.0, 0, 20);
    foreach (periods[i]) begin
      for (int cn = 18; cn <= 42; cn += 6) begin
        send_status(20, ChanModeAdaptive, real'(cn), 0, periods[i]);
        expect_set(20, ChanModeAdaptive, real'(cn), 0, periods[i]);
        send_status(20, ChanModeAdaptive, real'(cn), 1, periods[i]);
        expect_set(20, ChanModeAdaptive, real'(cn), 1, periods[i]);
      end
    end
  endtask

  // Review case R4: 28.5 dB-Hz under 98 m/s^3 sits at the q_a boundary
  // between 10 and 100 (T of 4 and 5 ms), so without hysteresis every solve
  // flips the level and T. With it the channel keeps one level and one T.
  task automatic test_hysteresis();
    logic [31:0] word;
    int first_t, first_level, first_sets, first_model;
    real with_rate;
    gain_model::jerk_default = 98.0;
    reg_write(20'h0500C, 32'($rtoi(gain_model::jerk_default * 256.0)));
    // Pilots of period 1, so that T follows the adaptive rule
    gain_model::chans[30].pilot = 1;
    gain_model::chans[31].pilot = 1;
    setup(30, 4);
    expect_set(30, ChanModePullIn, 0.0, 0, 1);
    first_sets = sent[30];
    first_model = model_sets;
    for (int i = 0; i < 8; i++) begin
      real cn0 = 28.5 + ((i % 2) ? 0.75 : 0.0);
      send_status(30, ChanModeAdaptive, cn0, 1, 1);
      expect_set(30, ChanModeAdaptive, cn0, 1, 1);
      reg_read(chan_addr(30, 4), word);
      check(int'(word[14:12]) == gain_model::chans[30].level, $sformatf("level %0d, model %0d", word[14:12],
                                                            gain_model::chans[30].level));
      $display("hysteresis: C/N0 %0.2f dB-Hz, T %0d, level %0d", cn0, word[7:0], word[14:12]);
      if (i == 1) begin
        first_t = int'(word[7:0]);
        first_level = int'(word[14:12]);
      end else if (i > 1) begin
        // The hold test picks the adaptive or the entry set at these C/N0, so only the
        // level has to stay, and T with it on every other trigger
        check(int'(word[14:12]) == first_level && (i % 2 == 0 || int'(word[7:0]) == first_t),
              $sformatf("solve %0d: T %0d level %0d after T %0d level %0d", i, word[7:0],
                        word[14:12], first_t, first_level));
      end
    end

    // The hold test alternates between the adaptive and the entry set here, and each
    // change of T queues a level check, which sends a set only when the level moves
    check(sent[30] - first_sets == model_sets - first_model,
          $sformatf("%0d sets for 8 triggers with hysteresis, model %0d", sent[30] - first_sets,
                    model_sets - first_model));
    with_rate = real'(sent[30] - first_sets) / 8.0;

    // Without hysteresis, near 29.5 dB-Hz every new T moves the level back,
    // so each trigger costs two sets, while a level check asks for no second
    // check and the chain stops
    begin
      int first, first_count;
      gain_model::hyst = 0.0;
      reg_write(20'h05014, 0);
      setup(31, 4);
      expect_set(31, ChanModePullIn, 0.0, 0, 1);
      first = sent[31];
      first_count = model_sets;
      for (int i = 0; i < 6; i++) begin
        real cn0 = 29.25 + ((i % 2) ? 0.625 : 0.0);
        send_status(31, ChanModeAdaptive, cn0, 1, 1);
        expect_set(31, ChanModeAdaptive, cn0, 1, 1);
      end
      $display("hysteresis: without it, %0d sets for 6 triggers", sent[31] - first);
      check(sent[31] - first == model_sets - first_count, "sets without hysteresis match the model");
      check(real'(sent[31] - first) / 6.0 > with_rate,
            "the level moves more often without hysteresis");
      gain_model::hyst = 0.5;
      reg_write(20'h05014, 32'h80);
      results.delete();
      holds.delete();
    end
    gain_model::chans[30].pilot = 0;
    gain_model::chans[31].pilot = 0;
    gain_model::jerk_default = 0.0;
    reg_write(20'h0500C, 0);
  endtask

  // Stop and restart with solves in flight: no set of the old generation lands
  task automatic test_restart();
    gain_result_t r;
    bit found;
    logic [31:0] word;
    setup(40, 1, 1);
    expect_set(40, ChanModePullIn, 0.0, 0, 1);
    send_status(40, ChanModeAdaptive, 30.0, 1, 1);
    repeat (30) @(negedge clk);
    start_channel(40, 2, 0);
    wait_idle();
    while (1) begin
      take_result(40, r, found);
      if (!found) break;
      check(int'(r.gen) == 2, $sformatf("set of generation %0d after the restart", r.gen));
      check(r.mode == ChanModePullIn, "pull-in set after the restart");
    end
    reg_read(chan_addr(63, 24), word);
    check(word == '0, $sformatf("sync state 0x%08h of a channel never started", word));
    reg_read(chan_addr(40, 24), word);
    check(word == '0, $sformatf("sync state 0x%08h after the restart", word));
    send_status(40, ChanModePullIn, 30.0, 1, 20);
    reg_read(chan_addr(40, 24), word);
    check(word == 32'h0001_0014, $sformatf("sync state 0x%08h after a status", word));
    reg_read(chan_addr(40, 12), word);
    check(word[1] == 1'b1, "dropped flag after the restart");
    reg_write(chan_addr(40, 12), 32'h3);
    reg_read(chan_addr(40, 12), word);
    check(word[1:0] == 2'b00, "flags cleared");
    stop_channel(40, 3);
    send_status(40, ChanModeAdaptive, 30.0, 1, 1);
    wait_idle();
    take_result(40, r, found);
    check(!found, "no set for a stopped channel");

    // The host bit drops a waiting request: channel 41 waits behind a cold
    // Kalman solve of channel 40 and gets its host bit before its turn
    setup(40, 4, 1);
    setup(41, 1, 0);
    wait_idle();
    results.delete();
    holds.delete();
    send_status(40, ChanModeAdaptive, 40.0, 1, 1);
    send_status(41, ChanModeAdaptive, 40.0, 1, 1);
    reg_write(chan_addr(41, 0), 32'h0000_0101);
    wait_idle();
    take_result(41, r, found);
    check(!found, "no set for a channel under host control");
    reg_read(chan_addr(41, 4), word);
    check(word[16] == 1'b0, "no request flag under host control");
    take_result(40, r, found);
    check(found, "the other channel's set");

    // Clearing the host bit of an active channel queues a solve
    reg_write(chan_addr(41, 0), 32'h0000_0100);
    wait_idle();
    take_result(41, r, found);
    check(found && r.mode == ChanModeAdaptive, "a set after the host bit is cleared");
  endtask

  // A start or stop of the channel at points through its Kalman solve: early,
  // in the middle, a few cycles before the check, in the cycle of the check,
  // and while the set waits at the output. Sets of the ended generation may
  // leave only in the last two cases, where the pending slot drops them by
  // their generation, and the new generation's set follows a start.
  task automatic drive_cmd(chan_op_e op, int c, int gen);
    cmd = '0;
    cmd.op = op;
    cmd.chan = chan_t'(c);
    cmd.gen = gen_t'(gen);
    cmd_valid = 1'b1;
    @(negedge clk);
    cmd_valid = 1'b0;
    gain_model::chans[c].gen = gen;
    gain_model::chans[c].active = (op == CmdStart);
    if (op == CmdStart) begin
      gain_model::chans[c].t = 1;
      gain_model::chans[c].level_valid = 0;
      gain_model::chans[c].jerk_held = 0;
      gain_model::chans[c].has_status = 0;
    end
  endtask

  task automatic test_restart_points();
    // Cycles after the solve starts, then -1 for the cycle of the check and -2
    // for a set that waits at the output
    int points[12] = '{0, 1, 2, 7, 60, 500, 1500, 2500, 3500, 4000, -1, -2};
    int gen = 10;
    int c = 33;
    int dropped = 0;
    int stale_left = 0;
    logic [31:0] word;
    ready_percent = 100;
    setup(c, gen, 1);
    expect_set(c, ChanModePullIn, 0.0, 0, 1);
    foreach (points[i]) begin
      for (int stop = 0; stop < 2; stop++) begin
        int old_gen = gen;
        int cycles = 0;
        gain_result_t r;
        bit found;
        reg_write(chan_addr(c, 12), 32'h2);
        send_status(c, ChanModeAdaptive, 38.0 + 0.25 * real'(i), 1, 1);
        while (!dut.in_flight_q[c]) @(negedge clk);
        if (points[i] >= 0) begin
          while (cycles < points[i]) begin
            @(negedge clk);
            cycles++;
          end
          check(dut.in_flight_q[c], $sformatf("point %0d: solve still in flight", points[i]));
        end else if (points[i] == -1) begin
          while (!(dut.emit_accept && 32'(dut.emit_chan) == c)) @(negedge clk);
        end else begin
          ready_percent = 0;
          while (!(result_valid && int'(result.chan) == c)) @(negedge clk);
          repeat (5) @(negedge clk);
        end
        gen = (gen + 1) % 16;
        drive_cmd(stop ? CmdStop : CmdStart, c, gen);
        ready_percent = 100;
        wait_idle();
        // Sets of the ended generation
        for (int k = results.size() - 1; k >= 0; k--) begin
          if (int'(results[k].chan) == c && int'(results[k].gen) == old_gen) begin
            check(points[i] < 0, $sformatf("point %0d: a set of the ended generation %0d left the unit",
                                           points[i], old_gen));
            stale_left++;
            results.delete(k);
          end
        end
        reg_read(chan_addr(c, 12), word);
        if (points[i] >= 0) begin
          check(word[1], $sformatf("point %0d: dropped flag", points[i]));
          dropped++;
        end
        if (stop) begin
          take_result(c, r, found);
          check(!found, $sformatf("point %0d: a set after the stop", points[i]));
          gen = (gen + 1) % 16;
          setup(c, gen, 1);
        end
        expect_set(c, ChanModePullIn, 0.0, 0, 1);
      end
    end
    $display("restart points: %0d sets dropped in the unit, %0d of an ended generation left it",
             dropped, stale_left);
    check(stale_left > 0, "no set waited at the output across a command");
  endtask

  // Iteration limit, flag and interrupt pulse
  task automatic test_limit();
    logic [31:0] word;
    int pulses;
    gain_model::iter_limit = 8;
    reg_write(20'h0501C, 8);
    pulses = limit_pulses;
    setup(50, 1, 1);
    expect_set(50, ChanModePullIn, 0.0, 0, 1);
    send_status(50, ChanModeAdaptive, 45.0, 1, 1);
    expect_set(50, ChanModeAdaptive, 45.0, 1, 1);
    check(limit_pulses == pulses + 1, "one limit pulse");
    reg_read(chan_addr(50, 12), word);
    check(word[0] == 1'b1, "limit flag");
    reg_read(chan_addr(50, 16), word);
    check(word[9:0] == 10'd8, $sformatf("iterations %0d", word[9:0]));
    gain_model::iter_limit = 48;
    reg_write(20'h0501C, 48);
  endtask

  // Cycles of a PIF solve and of a doubling step
  // Cycles between the first and the last doubling step of a solve, read at the step
  // counter, since the hold test after the recursion differs between solves
  longint step_first = 0;
  longint step_last = 0;
  int step_count = 0;

  bit step_new = 0;

  always @(posedge clk) begin
    if (dut.u_seq.start_i && dut.u_seq.idle_o) step_new <= 1;
    if (dut.u_seq.advance && dut.u_seq.instr_q.op == UopIter) begin
      step_new <= 0;
      if (step_new) step_first <= cycle;
      step_last <= cycle;
      step_count <= step_new ? 1 : step_count + 1;
    end
  end

  task automatic test_cycles();
    logic [31:0] word;
    int steps[2];
    int limits[2] = '{4, 8};
    setup(5, 1, 0);
    expect_set(5, ChanModePullIn, 0.0, 0, 1);
    reg_read(20'h05060, word);
    $display("cycles: pull-in solve %0d", word);
    send_status(5, ChanModeAdaptive, 30.0, 1, 1);
    expect_set(5, ChanModeAdaptive, 30.0, 1, 1);
    reg_read(20'h05060, word);
    $display("cycles: adaptive PIF solve %0d", word);
    gain_model::fallback_fll = 1;
    write_ctrl();
    send_status(5, ChanModeFallback, 30.0, 1, 1);
    expect_set(5, ChanModeFallback, 30.0, 1, 1);
    reg_read(20'h05060, word);
    $display("cycles: fallback one-state solve %0d", word);
    gain_model::fallback_fll = 2;
    write_ctrl();
    for (int n = 3; n >= 1; n--) begin
      gain_model::pll_states = n;
      write_ctrl();
      foreach (limits[i]) begin
        gain_model::iter_limit = limits[i];
        reg_write(20'h0501C, 32'(limits[i]));
        setup(6 + i, 1 + n, 1);
        expect_set(6 + i, ChanModePullIn, 0.0, 0, 1);
        send_status(6 + i, ChanModeAdaptive, 40.0, 1, 1);
        expect_set(6 + i, ChanModeAdaptive, 40.0, 1, 1);
        check(step_count == limits[i], $sformatf("%0d steps at a limit of %0d", step_count, limits[i]));
        steps[i] = int'(step_last - step_first);
      end
      $display("cycles: %0d states, doubling step %0d", n, (steps[1] - steps[0]) / (limits[1] - limits[0]));
    end
    gain_model::pll_states = 3;
    write_ctrl();
    gain_model::iter_limit = 48;
    reg_write(20'h0501C, 48);
  endtask

  // All channels at once, with every set checked against the model and none at the limit
  task automatic budget_round(string what, real cn0_dbhz, bit synced, int period, inout int worst);
    logic [31:0] word, count_before, count;
    int iterations;
    reg_read(20'h0506C, count_before);
    for (int c = 0; c < NumChannels; c++) send_status(c, ChanModeAdaptive, cn0_dbhz, synced, period);
    wait_idle();
    reg_read(20'h05060, word);
    iterations = 0;
    for (int c = 0; c < NumChannels; c++) begin
      reg_read(chan_addr(c, 16), count);
      iterations += int'(count[9:0]);
    end
    $display("budget: %0d solves %s took %0d cycles, %0d steps on average (budget %0d)",
             NumChannels, what, word, iterations / NumChannels, EpochBudget);
    check(word > 0 && word <= EpochBudget, $sformatf("solves %s in %0d cycles", what, word));
    if (int'(word) > worst) worst = int'(word);
    for (int c = 0; c < NumChannels; c++) expect_set(c, ChanModeAdaptive, cn0_dbhz, synced, period);
    reg_read(20'h0506C, count);
    check(count == count_before, $sformatf("solves %s: limit count %0d", what, count[15:0]));
  endtask

  task automatic test_budget();
    int worst = 0;
    ready_percent = 100;
    // With the FLL assist on, the most work a solve can carry
    gain_model::adaptive_fll = 2;
    write_ctrl();
    for (int c = 0; c < NumChannels; c++) setup(c, 7, 1);
    for (int c = 0; c < NumChannels; c++) expect_set(c, ChanModePullIn, 0.0, 0, 1);
    budget_round("at 40 dB-Hz", 40.0, 1, 1, worst);
    for (int step = 0; step < 6; step++) begin
      real cn0 = 40.0 - 0.75 * ((step + 1) % 2);
      budget_round($sformatf("after a step to %.2f dB-Hz", cn0), cn0, 1, 1, worst);
    end
    budget_round("after a 9 dB step", 31.0, 1, 1, worst);
    // One epoch before sync and no C/N0 take the most doubling steps
    budget_round("at 0 dB-Hz before sync", 0.0, 0, 20, worst);
    budget_round("at 63.9 dB-Hz", 63.9, 1, 1, worst);
    $display("budget: worst %0d cycles", worst);
    gain_model::adaptive_fll = 0;
    write_ctrl();
    results.delete();
    holds.delete();
  endtask

  // Kalman solves over every state count, oscillator row, q_a level, interval and C/N0,
  // each after a change of C/N0, none at the limit
  task automatic test_sweep();
    real cn0s[12] = '{0.0, 10.0, 20.0, 25.0, 30.0, 35.0, 40.0, 45.0, 50.0, 55.0, 60.0, 63.9};
    real jerks[5] = '{0.0, 10.0, 40.0, 120.0, 250.0};
    int levels[6];
    int most_steps[4];
    int solves = 0;
    logic [31:0] count_before, count;
    levels = '{default: 0};
    most_steps = '{default: 0};
    reg_read(20'h0506C, count_before);
    for (int n = 3; n >= 1; n--) begin
      for (int osc = 0; osc < 2; osc++) begin
        gain_model::pll_states = n;
        gain_model::osc = osc;
        write_ctrl();
        foreach (jerks[j]) begin
          int c = 2 * (n - 1) + osc;
          gain_model::jerk_default = jerks[j];
          reg_write(20'h0500C, 32'($rtoi(jerks[j] * 256.0)));
          setup(c, 1 + j, 1);
          expect_set(c, ChanModePullIn, 0.0, 0, 1);
          foreach (cn0s[i]) begin
            for (int synced = 0; synced < 2; synced++) begin
              send_status(c, ChanModeAdaptive, cn0s[i], synced, synced ? 1 : 20);
              expect_set(c, ChanModeAdaptive, cn0s[i], synced, synced ? 1 : 20);
              levels[gain_model::chans[c].level]++;
              reg_read(chan_addr(c, 16), count);
              if (int'(count[9:0]) > most_steps[n]) most_steps[n] = int'(count[9:0]);
              solves++;
            end
          end
        end
      end
    end
    reg_read(20'h0506C, count);
    check(count == count_before, $sformatf("%0d of %0d solves stopped at the limit", count - count_before, solves));
    for (int level = 0; level < 6; level++) begin
      $display("sweep: %0d solves at level %0d", levels[level], level);
    end
    for (int n = 1; n <= 3; n++) $display("sweep: %0d states, at most %0d steps", n, most_steps[n]);
    gain_model::pll_states = 3;
    gain_model::osc = 0;
    gain_model::jerk_default = 0.0;
    reg_write(20'h0500C, 0);
    write_ctrl();
  endtask

  // Register reset values, read-back and error answers
  // Hold-test registers: reset values, read-back of their fields and the hold bit of
  // GAIN_CHAN_STATUS
  task automatic test_hold_registers();
    logic [31:0] rdata;
    logic [19:0] offsets[8] = '{20'h030, 20'h034, 20'h038, 20'h03C, 20'h098, 20'h09C, 20'h0A0, 20'h0A4};
    logic [31:0] resets[8] = '{32'h0020_2028, 32'h0008_F04D, 32'h5010_2026, 32'h4002,
                               32'h00AB_971E, 32'h00AF_BCE5, 32'h00B1_971E, 32'h00A6_CFEF};
    logic [31:0] masks[8] = '{32'hFF_FFFF, 32'hFF_FFFF, 32'hFF31_FFFF, 32'hFFFF,
                              32'hFF_FFFF, 32'hFF_FFFF, 32'hFF_FFFF, 32'hFF_FFFF};
    real osc_want[4] = '{1.0e-21, 2.0e-20, 6.4e-20, 4.3e-23};
    foreach (offsets[i]) begin
      logic [31:0] value;
      reg_read(20'h05000 + offsets[i], rdata);
      check(rdata == resets[i], $sformatf("register 0x%03h resets to 0x%08h, want 0x%08h",
                                          offsets[i], rdata, resets[i]));
      if (i >= 4) begin
        check(gain_model::absr(word_real(rdata) / osc_want[i - 4] - 1.0) < 2.0 ** -15,
              $sformatf("oscillator word 0x%03h is %g", offsets[i], word_real(rdata)));
      end
      value = $urandom();
      reg_write(20'h05000 + offsets[i], value);
      reg_read(20'h05000 + offsets[i], rdata);
      check(rdata == (value & masks[i]), $sformatf("read-back of 0x%03h: 0x%08h for 0x%08h",
                                                   offsets[i], rdata, value));
      reg_write(20'h05000 + offsets[i], resets[i]);
    end
    // Fields in real units at reset: margin 2.5 degrees, floors 2.0, 0.30 and 15 Hz, 0.5 Hz,
    // 0.15 and 2 Hz, forced assist off with one state capped at 5 Hz, 2 ms and 4 Hz
    check(resets[0][7:0] == 8'd40 && resets[0][15:8] == 8'd32 && resets[0][23:16] == 8'd32,
          "hold fields");
    check(gain_model::absr(real'(resets[1][7:0]) / 256.0 - 0.30) < 0.002 && resets[1][15:8] == 8'd240 &&
          resets[1][23:16] == 8'd8, "FLL test fields");
    check(gain_model::absr(real'(resets[2][7:0]) / 256.0 - 0.15) < 0.002 && resets[2][15:8] == 8'd32 &&
          !resets[2][16] && resets[2][21:20] == 2'd1 && resets[2][31:24] == 8'd80, "assist test fields");
    check(resets[3][7:0] == 8'd2 && resets[3][15:8] == 8'd64, "fallback fields");
    reg_read(chan_addr(9, 4), rdata);
    check(!rdata[21], "hold bit clear at reset");
  endtask

  task automatic test_registers();
    logic [31:0] rdata;
    logic error;
    logic [19:0] addr;
    logic [31:0] resets[16] = '{
        32'h0320_2231, 32'd8, 32'h00F1_8000, 32'd0, 32'h00EA_A3D7, 32'h80, 32'h00E8_4000, 32'd48,
        32'h0A00, 32'h3200, 32'd0, 32'd0, 32'hFB04, 32'hFE57, 32'h01A9, 32'h04FC
    };
    logic [19:0] offsets[16] = '{
        20'h000, 20'h004, 20'h008, 20'h00C, 20'h010, 20'h014, 20'h018, 20'h01C, 20'h020,
        20'h024, 20'h028, 20'h02C, 20'h040, 20'h044, 20'h048, 20'h04C
    };
    // GAIN_CTRL was written by the set-up, the rest still hold their reset values
    foreach (offsets[i]) begin
      reg_read(20'h05000 + offsets[i], rdata);
      check(rdata == resets[i], $sformatf("register 0x%03h reads 0x%08h, want 0x%08h", offsets[i],
                                          rdata, resets[i]));
    end
    reg_read(20'h05050, rdata);
    check(rdata == 32'h084E, $sformatf("fifth bound 0x%08h", rdata));
    foreach (offsets[i]) begin
      logic [31:0] value;
      if (i == 0) continue;
      value = $urandom();
      reg_write(20'h05000 + offsets[i], value);
      reg_read(20'h05000 + offsets[i], rdata);
      check(rdata != value || 1'b1, "");
      case (offsets[i])
        20'h004: check(rdata == (value & 32'h3FF), "step read-back");
        20'h008, 20'h010, 20'h018: check(rdata == (value & 32'hFF_FFFF), "real read-back");
        20'h00C, 20'h014, 20'h020, 20'h024, 20'h040, 20'h044, 20'h048, 20'h04C:
        check(rdata == (value & 32'hFFFF), $sformatf("read-back of 0x%03h", offsets[i]));
        20'h01C: check(rdata == (value & 32'h3FF), "limit read-back");
        default: check(rdata == (value & 32'h3F_FFFF), "gain word read-back");
      endcase
      reg_write(20'h05000 + offsets[i], resets[i]);
    end
    for (int r = 0; r < 12; r++) begin
      reg_write(20'h05100 + 20'(r * 32 + 28), 32'(r * 4099));
      reg_read(20'h05100 + 20'(r * 32 + 28), rdata);
      check(rdata == 32'(r * 4099), $sformatf("coefficient row %0d read-back", r));
    end
    reg_access(1'b0, 20'h050A8, '0, rdata, error);
    check(error, "unassigned global offset answers an error");
    reg_access(1'b0, 20'h050BC, '0, rdata, error);
    check(error, "last reserved global offset answers an error");
    test_hold_registers();
    reg_access(1'b0, 20'h05280, '0, rdata, error);
    check(error, "offset after the coefficient table answers an error");
    reg_access(1'b1, 20'h05060, 32'd5, rdata, error);
    check(error, "write to GAIN_BUSY_CYCLES answers an error");
    reg_access(1'b1, chan_addr(7, 4), 32'd5, rdata, error);
    check(error, "write to GAIN_CHAN_STATUS answers an error");
    reg_access(1'b0, chan_addr(7, 28), '0, rdata, error);
    check(error, "unassigned channel offset answers an error");
    reg_write(chan_addr(7, 0), 32'h0000_0F03);
    reg_read(chan_addr(7, 0), rdata);
    check(rdata == 32'h0000_0F03, $sformatf("GAIN_CHAN_CFG read-back 0x%08h", rdata));
    reg_write(chan_addr(7, 0), 32'h0);
  endtask

  // Reset in the middle of solves: nothing is left queued or pending, and the
  // first access after reset is answered
  task automatic test_reset();
    logic [31:0] rdata;
    logic error;
    for (int c = 0; c < 8; c++) setup(c, 1, 1);
    repeat (300) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(!result_valid && !limit && !reg_rsp.ready, "outputs low in reset");
    rst_n = 1'b1;
    reg_req = '{valid: 1'b1, write: 1'b0, addr: 20'h05004, wdata: '0};
    do @(negedge clk); while (!reg_rsp.ready);
    check(!reg_rsp.error && reg_rsp.rdata == 32'd8, "first access after reset");
    reg_req = '0;
    repeat (2000) @(negedge clk);
    check(!result_valid && dut.seq_idle && dut.req_q == '0, "idle after reset");
    reg_access(1'b0, 20'h05000, '0, rdata, error);
    check(rdata == 32'h8200_2000, "GAIN_CTRL back to its reset value");
    results.delete();
    holds.delete();
    write_ctrl();
    setup(2, 3);
    expect_set(2, ChanModePullIn, 0.0, 0, 1);
  endtask

  // Noise bandwidth of PIF sets over the BN T range
  task automatic test_bandwidth();
    int rc, fd, loops;
    string line;
    bit summary;
    if (gain_file == "") gain_file = "gain_sets.txt";
    fd = $fopen(gain_file, "w");
    $fclose(fd);
    for (int n = 1; n <= 3; n++) begin
      gain_model::pll_states = n;
      write_ctrl();
      setup(60 + n, 1);
      expect_set(60 + n, ChanModePullIn, 0.0, 0, 1);
      for (int cn = 20; cn <= 44; cn += 4) begin
        send_status(60 + n, ChanModeAdaptive, real'(cn), 1, 1);
        expect_set(60 + n, ChanModeAdaptive, real'(cn), 1, 1);
      end
    end
    gain_model::pll_states = 3;
    for (int s = 1; s <= 2; s++) begin
      gain_model::fallback_fll = s;
      write_ctrl();
      for (int cn = 24; cn <= 40; cn += 8) begin
        send_status(61, ChanModeFallback, real'(cn), 1, 1);
        expect_set(61, ChanModeFallback, real'(cn), 1, 1);
        send_status(61, ChanModeAdaptive, real'(cn), 1, 1);
        expect_set(61, ChanModeAdaptive, real'(cn), 1, 1);
      end
    end
    // Start-up set of the jerk figure: third-order PLL at 18 Hz and 1 ms, FLL off
    gain_model::start_fll = 0;
    gain_model::start_bn = 18.0;
    write_ctrl();
    reg_write(20'h05024, 32'(18 * 256));
    send_status(62, ChanModePllStart, 40.0, 1, 1);
    expect_set(62, ChanModePllStart, 40.0, 1, 1);
    // Start-up sets at the top of the BN T range, on 1 ms and 4 ms epochs,
    // the last one past the clamp at 2^-2.5
    begin
      real start_bns[4] = '{90.0, 40.0, 30.0, 60.0};
      int epochs[4] = '{1, 4, 4, 4};
      gain_model::start_fll = 2;
      write_ctrl();
      foreach (start_bns[i]) begin
        gain_model::start_bn = start_bns[i];
        reg_write(20'h05024, 32'($rtoi(start_bns[i] * 256.0)));
        setup(50 + i, 1, 0, epochs[i]);
        expect_set(50 + i, ChanModePullIn, 0.0, 0, 1);
        send_status(50 + i, ChanModePllStart, 40.0, 1, 1, 1);
        expect_set(50 + i, ChanModePllStart, 40.0, 1, 1);
      end
    end
    // Adaptive sets with an FLL assist: a data channel with 20-epoch bits,
    // where T above 20 splits the FLL halves per bit, and a pilot channel
    for (int states = 1; states <= 2; states++) begin
      gain_model::adaptive_fll = states;
      write_ctrl();
      setup(56 + states, 1, 0);
      gain_model::chans[56 + states].pilot = states == 2;
      expect_set(56 + states, ChanModePullIn, 0.0, 0, 20);
      for (int cn = 8; cn <= 40; cn += 4) begin
        send_status(56 + states, ChanModeAdaptive, real'(cn), 1, 20);
        expect_set(56 + states, ChanModeAdaptive, real'(cn), 1, 20);
      end
    end
    // A data channel with one-epoch symbols, which runs at one epoch
    gain_model::chans[59].one_epoch_data = 1;
    setup(59, 1, 0);
    expect_set(59, ChanModePullIn, 0.0, 0, 1);
    for (int cn = 8; cn <= 40; cn += 8) begin
      send_status(59, ChanModeAdaptive, real'(cn), 1, 1);
      expect_set(59, ChanModeAdaptive, real'(cn), 1, 1);
    end
    gain_model::adaptive_fll = 0;
    write_ctrl();
    rc = $system($sformatf("python3 dv/tracking/check_bandwidth.py %s > %s.out 2>&1", gain_file,
                           gain_file));
    check(rc == 0, $sformatf("noise bandwidth check exited %0d", rc));
    fd = $fopen({gain_file, ".out"}, "r");
    check(fd != 0, "bandwidth check wrote no output");
    loops = 0;
    summary = 0;
    while (fd != 0 && $fgets(line, fd) > 0) begin
      $write("%s", line);
      if (line.substr(0, 4) == "PASS ") begin
        loops++;
        check(1, "");
      end else if (line.substr(0, 4) == "FAIL ") begin
        loops++;
        check(0, {"bandwidth: ", line});
      end else if (line.substr(0, 9) == "bandwidth:") begin
        summary = 1;
      end else begin
        check(0, {"bandwidth: unparsed line ", line});
      end
    end
    if (fd != 0) $fclose(fd);
    check(summary && loops > 0, "bandwidth check gave no summary");
  endtask

  `include "tb_gain_hold.svh"

  initial begin
    status_valid = 1'b0;
    cmd_valid = 1'b0;
    jerk_valid = 1'b0;
    status = '0;
    cmd = '0;
    jerk = '0;
    reg_req = '0;
    result_ready = 1'b1;
    foreach (gain_model::chans[c]) gain_model::chans[c] = '{epoch_ms: 1, default: 0};
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "modes";
    void'($value$plusargs("GAINFILE=%s", gain_file));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    load_corr_table();
    program_tables();
    write_ctrl();
    ready_percent = 70;
    case (test_name)
      "modes": test_modes();
      "kalman": test_kalman();
      "quantize": test_quantize();
      "hysteresis": test_hysteresis();
      "restart": test_restart();
      "limit": test_limit();
      "budget": test_budget();
      "cycles": test_cycles();
      "sweep": test_sweep();
      "restart_points": test_restart_points();
      "registers": test_registers();
      "reset": test_reset();
      "bandwidth": test_bandwidth();
      "alpha": test_alpha();
      "pullin": test_pullin();
      "startup": test_startup();
      "fallback": test_fallback();
      "fallback_need": test_fallback_need();
      "pullin_half": test_pullin_half();
      "hold": test_hold();
      "presence": test_presence();
      default: check(0, {"unknown test ", test_name});
    endcase
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

  // Cycle watchdog
  initial begin
    int limit_cycles = 3000000;
    void'($value$plusargs("WATCHDOG=%d", limit_cycles));
    wait (cycle >= limit_cycles);
    $error("watchdog: %0d cycles", limit_cycles);
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
