// Real-arithmetic reference model of the gain unit
package gain_model_pkg;

  import lgn_pkg::*;
  import lgn_track_pkg::*;

  localparam real SamplePeriod = 1.0 / 48.0e6;
  localparam real Pi = 3.14159265358979323846;
  localparam real LambdaL1 = 0.190293673;
  localparam real LambdaL5 = 0.254828049;
  localparam int NumRows = 12;
  localparam int TableRows = 61;

  // Register map of the gain unit
  localparam logic [RegAddrW-1:0] CtrlAddr = RegionGain + 20'h000;
  localparam logic [RegAddrW-1:0] Cn0StepAddr = RegionGain + 20'h004;
  localparam logic [RegAddrW-1:0] KAddr = RegionGain + 20'h008;
  localparam logic [RegAddrW-1:0] JerkAddr = RegionGain + 20'h00C;
  localparam logic [RegAddrW-1:0] QaFloorAddr = RegionGain + 20'h010;
  localparam logic [RegAddrW-1:0] HystAddr = RegionGain + 20'h014;
  localparam logic [RegAddrW-1:0] TolAddr = RegionGain + 20'h018;
  localparam logic [RegAddrW-1:0] LimitAddr = RegionGain + 20'h01C;
  localparam logic [RegAddrW-1:0] PullinAddr = RegionGain + 20'h020;
  localparam logic [RegAddrW-1:0] StartBnAddr = RegionGain + 20'h024;
  localparam logic [RegAddrW-1:0] DllPropAddr = RegionGain + 20'h028;
  localparam logic [RegAddrW-1:0] DllIntAddr = RegionGain + 20'h02C;
  localparam logic [RegAddrW-1:0] BoundAddr = RegionGain + 20'h040;
  localparam logic [RegAddrW-1:0] BusyAddr = RegionGain + 20'h060;
  localparam logic [RegAddrW-1:0] SolveCountAddr = RegionGain + 20'h064;
  localparam logic [RegAddrW-1:0] DropCountAddr = RegionGain + 20'h068;
  localparam logic [RegAddrW-1:0] LimitCountAddr = RegionGain + 20'h06C;
  localparam logic [RegAddrW-1:0] PullinTableAddr = RegionGain + 20'h070;
  localparam logic [RegAddrW-1:0] StartCn0Addr = RegionGain + 20'h08C;
  localparam logic [RegAddrW-1:0] FallbackHalfAddr = RegionGain + 20'h090;
  localparam logic [RegAddrW-1:0] EntryQaAddr = RegionGain + 20'h094;
  localparam logic [RegAddrW-1:0] CoefAddr = RegionGain + 20'h100;
  localparam logic [RegAddrW-1:0] ChanCfgOffset = 20'h00;
  localparam logic [RegAddrW-1:0] ChanStatusOffset = 20'h04;
  localparam logic [RegAddrW-1:0] ChanBnOffset = 20'h08;
  localparam logic [RegAddrW-1:0] ChanFlagsOffset = 20'h0C;
  localparam logic [RegAddrW-1:0] ChanIterOffset = 20'h10;
  localparam logic [RegAddrW-1:0] ChanQaOffset = 20'h14;

  // Loop forms, in the column order of the correction table
  typedef enum int {
    FormPll1 = 0,
    FormPll2 = 1,
    FormPll3 = 2,
    FormFll1 = 3,
    FormFll2 = 4
  } loop_form_e;

  // Register number formats
  function automatic real log2r(real value);
    return $ln(value) / $ln(2.0);
  endfunction

  function automatic real real_value(logic [31:0] word);
    int exponent = int'($signed(word[23:16]));
    return real'(word[15:0]) * (2.0 ** exponent);
  endfunction

  // Largest mantissa that holds the value, so the word is exact for a power of two
  function automatic logic [31:0] real_word(real value);
    int exponent;
    real scaled;
    longint mantissa;
    if (value <= 0.0) return '0;
    exponent = $rtoi($floor(log2r(value))) - 15;
    scaled = value / (2.0 ** exponent);
    mantissa = longint'($floor(scaled + 0.5));
    if (mantissa > 65535) begin
      exponent++;
      mantissa = longint'($floor(value / (2.0 ** exponent) + 0.5));
    end
    return {8'd0, 8'(exponent), 16'(mantissa)};
  endfunction

  function automatic real slope_value(logic [31:0] word);
    return real'($signed(word[15:0])) / 4096.0;
  endfunction

  function automatic logic [31:0] slope_word(real value);
    return {16'd0, 16'($rtoi($floor(value * 4096.0 + 0.5)))};
  endfunction

  function automatic real log_value(logic [31:0] word);
    return real'($signed(word[15:0])) / 256.0;
  endfunction

  function automatic logic [31:0] log_word(real value);
    return {16'd0, 16'($rtoi($floor(value * 256.0 + 0.5)))};
  endfunction

  function automatic real hz_value(logic [31:0] word);
    return real'(word[15:0]) / 256.0;
  endfunction

  function automatic logic [31:0] hz_word(real value);
    return {16'd0, 16'($rtoi($floor(value * 256.0 + 0.5)))};
  endfunction

  function automatic real gain_real(gain_t g);
    return real'(g.mant) * (2.0 ** (-(16 + int'(g.expo))));
  endfunction

  // Base-2 logarithm of a programmed real, with the unit's value for zero
  function automatic real real_log2(logic [31:0] word);
    real value = real_value(word);
    if (value <= 0.0) return -512.0;
    return log2r(value);
  endfunction

  // Coefficient words of the Table III and Table V rows (row 2 level + osc, word w)
  function automatic logic [31:0] table_word(int r, int w);
    real pif_b1[12] = '{0.257, 0.700, 0.166, 0.190, 0.140, 0.140, 0.103, 0.104, 0.076, 0.074, 0.052, 0.052};
    real pif_mu1[12] = '{0.559, 0.583, 0.527, 0.487, 0.501, 0.473, 0.467, 0.459, 0.448, 0.438, 0.416, 0.415};
    real kf_b1[12] = '{0.272, 0.719, 0.247, 0.279, 0.211, 0.213, 0.163, 0.163, 0.121, 0.124, 0.092, 0.090};
    real kf_mu1[12] = '{0.567, 0.588, 0.555, 0.526, 0.537, 0.514, 0.511, 0.502, 0.492, 0.493, 0.482, 0.473};
    real b2[12] = '{1.191, 0.313, 1.677, 1.981, 2.212, 2.858, 3.597, 4.110, 5.662, 5.910, 8.271, 8.433};
    real mu2[12] = '{0.288, 0.258, 0.278, 0.179, 0.251, 0.181, 0.213, 0.183, 0.193, 0.184, 0.191, 0.187};
    // Table V has no q_a = 0 or 100 rows and no high-quality 1000 row. Those rows repeat the
    // row of the next lower q_a that it has (0.1 for 0).
    real b3[12] = '{0.133, 0.167, 0.133, 0.167, 0.246, 0.263, 0.420, 0.659, 0.420, 0.659, 1.049, 1.049};
    real mu3[12] = '{0.314, 0.264, 0.314, 0.264, 0.279, 0.264, 0.264, 0.265, 0.264, 0.265, 0.264, 0.264};
    case (w)
      0: return real_word(pif_b1[r]);
      1: return slope_word(pif_mu1[r]);
      2: return real_word(kf_b1[r]);
      3: return slope_word(kf_mu1[r]);
      4: return real_word(b2[r]);
      5: return slope_word(mu2[r]);
      6: return real_word(b3[r]);
      default: return slope_word(mu3[r]);
    endcase
  endfunction

  // 3 by 3 matrices of the Riccati recursion
  typedef real mat_t[3][3];

  function automatic mat_t mat_zero();
    mat_t m;
    foreach (m[i, j]) m[i][j] = 0.0;
    return m;
  endfunction

  function automatic mat_t mat_identity();
    mat_t m = mat_zero();
    for (int i = 0; i < 3; i++) m[i][i] = 1.0;
    return m;
  endfunction

  function automatic mat_t mat_add(mat_t x, mat_t y);
    mat_t m;
    foreach (m[i, j]) m[i][j] = x[i][j] + y[i][j];
    return m;
  endfunction

  function automatic mat_t mat_mul(mat_t x, mat_t y);
    mat_t m;
    foreach (m[i, j]) begin
      m[i][j] = 0.0;
      for (int k = 0; k < 3; k++) m[i][j] += x[i][k] * y[k][j];
    end
    return m;
  endfunction

  function automatic mat_t mat_transpose(mat_t x);
    mat_t m;
    foreach (m[i, j]) m[i][j] = x[j][i];
    return m;
  endfunction

  function automatic mat_t mat_inverse(mat_t x);
    mat_t m;
    real det;
    m[0][0] = x[1][1] * x[2][2] - x[1][2] * x[2][1];
    m[0][1] = x[0][2] * x[2][1] - x[0][1] * x[2][2];
    m[0][2] = x[0][1] * x[1][2] - x[0][2] * x[1][1];
    m[1][0] = x[1][2] * x[2][0] - x[1][0] * x[2][2];
    m[1][1] = x[0][0] * x[2][2] - x[0][2] * x[2][0];
    m[1][2] = x[0][2] * x[1][0] - x[0][0] * x[1][2];
    m[2][0] = x[1][0] * x[2][1] - x[1][1] * x[2][0];
    m[2][1] = x[0][1] * x[2][0] - x[0][0] * x[2][1];
    m[2][2] = x[0][0] * x[1][1] - x[0][1] * x[1][0];
    det = x[0][0] * m[0][0] + x[0][1] * m[1][0] + x[0][2] * m[2][0];
    foreach (m[i, j]) m[i][j] = m[i][j] / det;
    return m;
  endfunction

  // Expected content of one result
  typedef struct {
    bit send;
    int chan;
    int gen;
    int mode;
    int t_low;
    int t_high;
    int loop_mode;
    int pll_states;
    int fll_states;
    real gc;
    real gf;
    real gr;
    real hf;
    real hr;
    logic [31:0] dp;
    logic [31:0] di;
    real bn;
    real fll_bn;
    real settle;
    bit uses_row;
    bit kalman;
    bit limit;
    bit limit_sure;
    int iterations;
    real qa;
    int level;
    int level_alt;
    real cn0;
    bit enable;
    bit from_check;
  } gain_expect_t;

  // Channel state as the specification keeps it
  typedef struct {
    bit active;
    int gen;
    int band;
    int mode;
    bit has_status;
    int last_mode;
    bit last_synced;
    int last_period;
    bit last_aid_on;
    bit aid_check;
    bit last_pilot;
    bit last_absent;
    bit last_false_lock;
    int last_cn0;
    int t_prev;
    bit has_set;
    int cn0_set;
    bit has_level;
    int level;
    bit jerk_held;
    int jerk;
    real qa_last;
    bit host;
    bit kalman;
    int epoch_ms;
  } gain_chan_t;

  class gain_model;
    // Registers
    bit enable;
    bit osc;
    int pll_states;
    int start_fll;
    int fallback_fll;
    int adaptive_fll;
    int pullin_fll;
    int start_pll;
    bit start_kalman;
    int entry_fll;
    logic [31:0] pullin_table[1:7];
    int start_cn0;
    int fallback_half;
    logic [31:0] entry_qa_word;
    int cn0_step;
    logic [31:0] k_word;
    int jerk_reg;
    logic [31:0] qa_floor_word;
    logic [31:0] hyst_word;
    logic [31:0] tol_word;
    int kf_limit;
    logic [31:0] pullin_word;
    logic [31:0] start_bn_word;
    logic [31:0] dll_prop;
    logic [31:0] dll_int;
    logic [31:0] bound_word[1:5];
    logic [31:0] coef[NumRows][8];
    real table_c[TableRows][5];
    bit table_loaded;

    gain_chan_t chan[];

    function new(int channels);
      chan = new[channels];
      foreach (chan[c]) begin
        chan[c] = '{default: 0};
        chan[c].t_prev = 1;
        chan[c].epoch_ms = 1;
      end
      reset_registers();
    endfunction

    function void reset_registers();
      write_ctrl(32'h8200_2000);
      for (int i = 1; i <= 7; i++) pullin_table[i] = hz_word((i == 1) ? 4.0 : (i == 2) ? 8.0 : 12.0);
      start_cn0 = 560;
      fallback_half = 10;
      entry_qa_word = '0;
      cn0_step = 8;
      k_word = real_word(1.0);
      jerk_reg = 0;
      qa_floor_word = real_word(0.01);
      hyst_word = log_word(0.5);
      tol_word = real_word(2.0 ** -10);
      kf_limit = 48;
      pullin_word = hz_word(10.0);
      start_bn_word = hz_word(50.0);
      dll_prop = '0;
      dll_int = '0;
      bound_word[1] = 32'(16'(-1276));
      bound_word[2] = 32'(16'(-425));
      bound_word[3] = 32'd425;
      bound_word[4] = 32'd1276;
      bound_word[5] = 32'd2126;
      foreach (coef[r, w]) coef[r][w] = table_word(r, w);
    endfunction

    // Correction table: 61 rows of log2 x followed by one value per loop form
    function bit load_table(string path);
      int fd = $fopen(path, "r");
      string line;
      int row = 0;
      if (fd == 0) return 0;
      while (!$feof(fd) && row < TableRows) begin
        real lx, c0, c1, c2, c3, c4;
        line = "";
        void'($fgets(line, fd));
        if (line.len() == 0) continue;
        if (line[0] == "#" || (line[0] >= "a" && line[0] <= "z") || (line[0] >= "A" && line[0] <= "Z")) continue;
        if ($sscanf(line, "%f,%f,%f,%f,%f,%f", lx, c0, c1, c2, c3, c4) != 6) continue;
        table_c[row][0] = c0;
        table_c[row][1] = c1;
        table_c[row][2] = c2;
        table_c[row][3] = c3;
        table_c[row][4] = c4;
        row++;
      end
      $fclose(fd);
      table_loaded = (row == TableRows);
      return table_loaded;
    endfunction

    // Register writes mirrored from the testbench
    function void write_ctrl(logic [31:0] word);
      enable = word[0];
      osc = word[1];
      pll_states = (word[5:4] == 0) ? 3 : int'(word[5:4]);
      start_fll = (word[9:8] > 2) ? 2 : int'(word[9:8]);
      fallback_fll = (word[13:12] == 1) ? 1 : 2;
      adaptive_fll = (word[17:16] == 1) ? 1 : 2;
      pullin_fll = (word[21:20] == 1) ? 1 : 2;
      start_pll = (word[25:24] == 0) ? 3 : int'(word[25:24]);
      start_kalman = word[28];
      entry_fll = (word[31:30] == 3) ? 2 : int'(word[31:30]);
    endfunction

    function void write_chan_cfg(int c, logic [31:0] word);
      chan[c].host = word[0];
      chan[c].kalman = word[1];
      chan[c].epoch_ms = (word[11:8] == 0) ? 1 : int'(word[11:8]);
    endfunction

    // A register write. Returns the channel of a GAIN_CHAN_CFG write, which is a trigger, else -1.
    function int write_register(logic [RegAddrW-1:0] addr, logic [31:0] wdata);
      if (addr >= RegionGainChannel) begin
        int c = int'((addr - RegionGainChannel) >> 8);
        if ((addr & 20'hFF) == ChanCfgOffset && c < chan.size()) begin
          write_chan_cfg(c, wdata);
          return c;
        end
        return -1;
      end
      case (addr)
        CtrlAddr: write_ctrl(wdata);
        Cn0StepAddr: cn0_step = int'(wdata[9:0]);
        KAddr: k_word = wdata;
        JerkAddr: jerk_reg = int'(wdata[15:0]);
        QaFloorAddr: qa_floor_word = wdata;
        HystAddr: hyst_word = wdata;
        TolAddr: tol_word = wdata;
        LimitAddr: kf_limit = int'(wdata[9:0]);
        PullinAddr: pullin_word = wdata;
        StartBnAddr: start_bn_word = wdata;
        DllPropAddr: dll_prop = wdata;
        DllIntAddr: dll_int = wdata;
        StartCn0Addr: start_cn0 = int'(wdata[9:0]);
        FallbackHalfAddr: fallback_half = int'(wdata[7:0]);
        EntryQaAddr: entry_qa_word = wdata;
        default: begin
          if (addr >= PullinTableAddr && addr < PullinTableAddr + 28) pullin_table[int'((addr - PullinTableAddr) >> 2) + 1] = wdata;
          if (addr >= BoundAddr && addr < BoundAddr + 20) bound_word[int'((addr - BoundAddr) >> 2) + 1] = wdata;
          if (addr >= CoefAddr && addr < CoefAddr + 20'h180) coef[int'((addr - CoefAddr) >> 5)][int'(((addr - CoefAddr) >> 2) & 7)] = wdata;
        end
      endcase
      return -1;
    endfunction

    // Correction of one form at log2 x, by linear interpolation
    function real correction(loop_form_e form, real lx);
      real position = (lx + 10.0) * 8.0;
      int index = $rtoi($floor(position));
      real frac;
      if (index < 0) index = 0;
      if (index > TableRows - 2) index = TableRows - 2;
      frac = position - real'(index);
      return table_c[index][form] + frac * (table_c[index + 1][form] - table_c[index][form]);
    endfunction

    // PIF gains of one loop. Returns the clamped bandwidth x / Ti.
    // tau is the FLL half spacing, half the interval unless given
    function real pif(loop_form_e form, real bandwidth, real ti, ref gain_expect_t e, input real tau = 0.0);
      real x = bandwidth * ti;
      real low = 2.0 ** -10;
      real high = 2.0 ** -2.5;
      real bd, w;
      if (tau <= 0.0) tau = ti / 2.0;
      if (x < low) x = low;
      if (x > high) x = high;
      bd = correction(form, log2r(x)) * x / ti;
      if (settle_ms(form, x / ti) > e.settle) e.settle = settle_ms(form, x / ti);
      case (form)
        FormPll3: begin
          w = bd / 0.7845;
          e.gc = 2.4 * w * SamplePeriod;
          e.gf = 1.1 * w * w * ti * SamplePeriod;
          e.gr = w * w * w * ti * SamplePeriod * SamplePeriod;
        end
        FormPll2: begin
          w = bd / 0.53;
          e.gc = 1.414 * w * SamplePeriod;
          e.gf = w * w * ti * SamplePeriod;
        end
        FormPll1: begin
          w = 4.0 * bd;
          e.gc = w * SamplePeriod;
        end
        FormFll2: begin
          w = bd / 0.53;
          e.hf = 1.414 * w * ti * SamplePeriod / tau;
          e.hr = w * w * ti * SamplePeriod * SamplePeriod / tau;
        end
        default: begin
          w = 4.0 * bd;
          e.hf = w * ti * SamplePeriod / tau;
        end
      endcase
      return x / ti;
    endfunction

    // Settling time in ms: three time constants of the loop's slowest pole
    static function real settle_ms(loop_form_e form, real bandwidth);
      real k;
      case (form)
        FormPll1, FormFll1: k = 0.75;
        FormPll3: k = 3.0 * 0.7845 / 0.14847;
        default: k = 3.0 * 0.53 / 0.707;
      endcase
      return 1000.0 * k / bandwidth;
    endfunction

    // Pull-in bandwidth: the base register before the first C/N0, then bins of 2 dB-Hz
    function real pullin_hz(int cn0);
      int bin = (cn0 > 352) ? (cn0 - 352) / 32 : 0;
      if (cn0 == 0) return hz_value(pullin_word);
      if (bin < 1) bin = 1;
      if (bin > 7) bin = 7;
      return hz_value(pullin_table[bin]);
    endfunction

    function real lambda(int c);
      return (chan[c].band == int'(BandL5)) ? LambdaL5 : LambdaL1;
    endfunction

    // Root of alpha^4 - 4 alpha^3 - b alpha + b in (0, 1) by bisection, written as
    // b (1 - alpha) - alpha^3 (4 - alpha) so that small roots keep their precision
    static function real alpha_root(real b);
      real low = 0.0;
      real high = 1.0;
      for (int i = 0; i < 1200 && high > low; i++) begin
        real mid = (low + high) / 2.0;
        if (mid <= low || mid >= high) break;
        if (b * (1.0 - mid) - mid * mid * mid * (4.0 - mid) > 0.0) low = mid;
        else high = mid;
      end
      return (low + high) / 2.0;
    endfunction

    static function real appendix_b(real qa, real cn0_hz, real ti, real wave);
      real th = ti / 2.0;
      real sigma2 = (1.0 + 1.0 / (2.0 * th * cn0_hz)) / (th * cn0_hz) / (4.0 * Pi * Pi * th * th);
      return qa * ti * ti * ti / (wave * wave * sigma2);
    endfunction

    // Appendix A bandwidth of the one-state FLL at interval ti
    function real appendix_bw(int c, real qa, real cn0_hz, real ti);
      return alpha_root(appendix_b(qa, cn0_hz, ti, lambda(c))) / (4.0 * ti);
    endfunction

    // Number of boundaries at or below y
    function int count_bounds(real y);
      int n = 0;
      for (int i = 1; i <= 5; i++) if (log_value(bound_word[i]) <= y) n++;
      return n;
    endfunction

    // Level with hysteresis. alt differs from level when y is within 2^-10 of a decision point.
    function void find_level(int c, real y, output int level, output int alt);
      real h = log_value(hyst_word);
      real slack = 2.0 ** -10;
      int up_low, up_high, down_low, down_high;
      if (!chan[c].has_level) begin
        level = count_bounds(y);
        alt = (count_bounds(y - slack) != level) ? count_bounds(y - slack) : count_bounds(y + slack);
        return;
      end
      level = chan[c].level;
      alt = level;
      up_low = count_bounds(y - h - slack);
      up_high = count_bounds(y - h + slack);
      down_low = count_bounds(y + h - slack);
      down_high = count_bounds(y + h + slack);
      if (count_bounds(y - h) > level) level = count_bounds(y - h);
      else if (count_bounds(y + h) < level) level = count_bounds(y + h);
      if (up_low != up_high && up_high > chan[c].level) alt = (level == up_high) ? ((up_low > chan[c].level) ? up_low : chan[c].level) : up_high;
      if (down_low != down_high && down_low < chan[c].level) alt = (level == down_low) ? ((down_high < chan[c].level) ? down_high : chan[c].level) : down_low;
    endfunction

    // q_a of a solve
    function real find_qa(int c);
      real k = real_value(k_word);
      real floor_value = real_value(qa_floor_word);
      real jerk;
      real qa;
      real epoch = real'(chan[c].epoch_ms) * 1.0e-3;
      if (k < 0.5) k = 0.5;
      if (k > 1.0) k = 1.0;
      if (floor_value < 2.0 ** -24) floor_value = 2.0 ** -24;
      jerk = (chan[c].last_aid_on && chan[c].jerk_held) ? real'(chan[c].jerk) : real'(jerk_reg);
      jerk = jerk / 256.0;
      qa = k * k * jerk * jerk * real'(chan[c].t_prev) * epoch;
      return (qa > floor_value) ? qa : floor_value;
    endfunction

    // Interval fitted to the period. A data component with one-epoch symbols
    // gets one epoch, a pilot with period 1 the request.
    static function int fit_t(int request, int period, bit synced, bit pilot);
      int p = (period < 2) ? 1 : period;
      if (p > 1 && !synced) return 1;
      if (p == 1) return pilot ? request : 1;
      if (request >= p) return p * (request / p);
      for (int d = request; d >= 1; d--) if (p % d == 0) return d;
      return 1;
    endfunction

    static function int clamp_t(real t);
      real whole = $floor(t);
      if (whole < 1.0) return 1;
      if (whole > 200.0) return 200;
      return $rtoi(whole);
    endfunction

    // FLL half spacing: the bit under per-bit wipe-off, else half the interval
    function real half_spacing(int c, int t, real epoch);
      int period = (chan[c].last_period < 2) ? 1 : chan[c].last_period;
      int segment = (!chan[c].last_pilot && chan[c].last_synced && t > period) ? period : t;
      return real'(segment) * epoch / 2.0;
    endfunction

    // Steady-state Kalman gain by the doubling recursion. It runs four steps past the stop,
    // only to tell whether a unit that rounds to 24 bits might stop on the other side of the
    // limit.
    function void riccati(int c, int n, real ti, real qa, real cn0_hz, ref gain_expect_t e);
      mat_t a, q, ak, g, h;
      real kg[3];
      real kprev[3];
      real k_stop[3];
      real tol = real_value(tol_word);
      int limit = (kf_limit < 2) ? 2 : kf_limit;
      real scale = qa / (lambda(c) * lambda(c));
      real r = (1.0 + 1.0 / (2.0 * ti * cn0_hz)) / (2.0 * ti * cn0_hz) / (4.0 * Pi * Pi);
      real ti2 = ti * ti;
      real q3[3][3];
      int converged_at = 0;
      q3 = '{'{ti2 * ti2 * ti / 20.0, ti2 * ti2 / 8.0, ti2 * ti / 6.0},
             '{ti2 * ti2 / 8.0, ti2 * ti / 3.0, ti2 / 2.0},
             '{ti2 * ti / 6.0, ti2 / 2.0, ti}};
      a = mat_identity();
      q = mat_zero();
      if (n >= 2) a[0][1] = ti;
      if (n >= 3) begin
        a[0][2] = ti2 / 2.0;
        a[1][2] = ti;
      end
      for (int i = 0; i < n; i++) for (int j = 0; j < n; j++) q[i][j] = scale * q3[i][j];
      ak = mat_transpose(a);
      g = mat_zero();
      g[0][0] = 1.0 / r;
      h = q;
      for (int i = 0; i < 3; i++) begin
        kg[i] = 0.0;
        kprev[i] = 0.0;
        k_stop[i] = 0.0;
      end
      for (int iteration = 1; iteration <= limit + 4; iteration++) begin
        bit close = (iteration >= 2);
        mat_t w = mat_inverse(mat_add(mat_identity(), mat_mul(g, h)));
        mat_t ak_next = mat_mul(mat_mul(ak, w), ak);
        mat_t g_next = mat_add(g, mat_mul(mat_mul(mat_mul(ak, w), g), mat_transpose(ak)));
        mat_t h_next = mat_add(h, mat_mul(mat_mul(mat_mul(mat_transpose(ak), h), w), ak));
        ak = ak_next;
        g = g_next;
        h = h_next;
        for (int i = 0; i < 3; i++) kg[i] = h[i][0] / (h[0][0] + r);
        for (int i = 0; i < 3; i++) begin
          real diff = kg[i] - kprev[i];
          real mag = (kg[i] < 0.0) ? -kg[i] : kg[i];
          if (diff < 0.0) diff = -diff;
          if (diff > tol * mag) close = 0;
          kprev[i] = kg[i];
        end
        if (iteration <= limit && converged_at == 0) k_stop = kg;
        if (close && converged_at == 0) converged_at = iteration;
        if (converged_at != 0 && iteration >= limit) break;
      end
      e.limit = (converged_at == 0 || converged_at > limit);
      e.iterations = e.limit ? limit : converged_at;
      e.limit_sure = (converged_at == 0) || (converged_at + 2 <= limit);
      e.gc = k_stop[0] * SamplePeriod / ti;
      e.gf = (n >= 2) ? k_stop[1] * SamplePeriod : 0.0;
      e.gr = (n >= 3) ? k_stop[2] * SamplePeriod * SamplePeriod : 0.0;
    endfunction

    // Hold test, entry search and FLL tests by the tracking reference model, with the
    // unit's registers of those tests at their reset values
    function gain_ref_pkg::ref_setup_t ref_setup(int c, int order);
      gain_ref_pkg::ref_setup_t rs = gain_ref_pkg::reset_setup();
      rs.band = chan[c].band;
      rs.epoch_ms = chan[c].epoch_ms;
      rs.period = (chan[c].last_period < 2) ? 1 : chan[c].last_period;
      rs.pilot = chan[c].last_pilot;
      rs.synced = chan[c].last_synced;
      rs.cn0_code = chan[c].last_cn0;
      rs.jerk = real'((chan[c].last_aid_on && chan[c].jerk_held) ? chan[c].jerk : jerk_reg) / 256.0;
      rs.osc = osc;
      rs.order = order;
      rs.start_bn = hz_value(start_bn_word);
      return rs;
    endfunction

    function void no_loop(ref gain_expect_t e);
      e.fll_states = 0;
      e.gc = 0.0;
      e.gf = 0.0;
      e.gr = 0.0;
      e.hf = 0.0;
      e.hr = 0.0;
      e.bn = 0.0;
      e.fll_bn = 0.0;
      e.settle = 0.0;
    endfunction

    // Fallback T of one FLL half
    function int fallback_t(int c, int half);
      return fit_t(clamp_t(real'(2 * half) / real'(chan[c].epoch_ms)), chan[c].last_period,
                   chan[c].last_synced, chan[c].last_pilot);
    endfunction

    // Fallback set at one FLL half: its T and the FLL bandwidth of its rule after the FLL
    // test, with the rule's bandwidth before the test in rule. A limit_th above zero is the
    // spacing at which the test takes its limit.
    function real fallback_at(int c, ref gain_expect_t e, input int half, int row, real l, real cn0_hz,
                              output real rule, input real limit_th = 0.0);
      real epoch = real'(chan[c].epoch_ms) * 1.0e-3;
      real ti, tau, bw;
      e.uses_row = 1;
      e.gc = 0.0;
      e.gf = 0.0;
      e.gr = 0.0;
      e.hf = 0.0;
      e.hr = 0.0;
      e.settle = 0.0;
      e.t_low = fallback_t(c, half);
      e.t_high = e.t_low;
      ti = real'(e.t_low) * epoch;
      tau = half_spacing(c, e.t_low, epoch);
      e.loop_mode = int'(ModeFll);
      e.pll_states = 0;
      e.kalman = 0;
      e.fll_states = fallback_fll;
      if (fallback_fll == 1) bw = appendix_bw(c, e.qa, cn0_hz, ti);
      else bw = 2.0 ** (real_log2(coef[row][6]) + slope_value(coef[row][7]) * l);
      rule = bw;
      bw = gain_ref_pkg::fll_widest(ref_setup(c, 2), 0.0, bw, tau, fallback_fll, limit_th);
      if (chan[c].last_cn0 == 0 || bw <= 0.0) begin
        no_loop(e);
        return bw;
      end
      e.bn = pif((fallback_fll == 1) ? FormFll1 : FormFll2, bw, ti, e, tau);
      e.fll_bn = e.bn;
      return bw;
    endfunction

    // GAIN_FALLBACK_MIN at reset
    int half_min = 2;
    real half_need = 4.0;

    // Fallback set: halves from Hmin up by factors of two until one keeps the lower of Bneed
    // and the rule's bandwidth, then the largest half. The shorter halves take the FLL test's
    // limit at the spacing of the largest half's set.
    function void fallback_set(int c, ref gain_expect_t e, input int row, real l, real cn0_hz);
      real epoch = real'(chan[c].epoch_ms) * 1.0e-3;
      real rule;
      if (chan[c].last_cn0 != 0 && half_min > 0 && half_min < fallback_half) begin
        real long_th = half_spacing(c, fallback_t(c, fallback_half), epoch);
        for (int half = half_min; half < fallback_half; half *= 2) begin
          real bw = fallback_at(c, e, half, row, l, cn0_hz, rule, long_th);
          if (bw > 0.0 && bw >= ((rule < half_need) ? rule : half_need)) return;
        end
      end
      void'(fallback_at(c, e, fallback_half, row, l, cn0_hz, rule));
    endfunction

    // FLL assist of a PLL set where its assist test passes. Entry sets take entry_fll
    // states at every T when it is 1 or 2, and the adaptive rule otherwise.
    function void assist(int c, ref gain_expect_t e, input int row, real l, bit entry);
      real epoch = real'(chan[c].epoch_ms) * 1.0e-3;
      real ti = real'(e.t_low) * epoch;
      real tau = half_spacing(c, e.t_low, epoch);
      real bw = 2.0 ** (real_log2(coef[row][6]) + slope_value(coef[row][7]) * l);
      real settle = e.settle;
      int states;
      e.fll_states = 0;
      if (entry && entry_fll > 0) states = entry_fll;
      else if (e.t_low > 1) states = adaptive_fll;
      else return;
      if (!gain_ref_pkg::assist_passes(ref_setup(c, 2), 0.0, bw, tau, states)) return;
      e.fll_states = states;
      e.fll_bn = pif((states == 1) ? FormFll1 : FormFll2, bw, ti, e, tau);
      e.settle = settle;
    endfunction

    // A forced T or level replaces the model's where the specification lets either neighbour
    // result.
    function automatic gain_expect_t predict(int c, int force_t = 0, int force_level = -1);
      gain_expect_t e;
      real epoch = real'(chan[c].epoch_ms) * 1.0e-3;
      real cn0 = real'(chan[c].last_cn0);
      real l = cn0 * log2r(10.0) / 160.0;
      real cn0_hz = 10.0 ** (cn0 / 160.0);
      int row;
      bit start_mode;
      gain_ref_pkg::ref_entry_t entry;
      e = '{default: 0};
      e.chan = c;
      e.gen = chan[c].gen;
      e.mode = chan[c].mode;
      e.dp = dll_prop;
      e.di = dll_int;
      e.cn0 = cn0;
      e.limit_sure = 1;
      e.send = chan[c].active && chan[c].mode != int'(ChanModeIdle);
      e.enable = 1;
      start_mode = chan[c].mode == int'(ChanModePllStart) || chan[c].mode == int'(ChanModeReentry);
      e.qa = find_qa(c);
      if (start_mode && e.qa < real_value(entry_qa_word)) e.qa = real_value(entry_qa_word);
      find_level(c, log2r(e.qa), e.level, e.level_alt);
      if (force_level >= 0) e.level = force_level;
      row = 2 * e.level + int'(osc);
      e.t_low = 1;
      e.t_high = 1;
      case (chan[c].mode)
        int'(ChanModePullIn): begin
          real bandwidths[8];
          gain_ref_pkg::ref_fll_t pull;
          bandwidths[0] = hz_value(pullin_word);
          for (int i = 1; i < 8; i++) bandwidths[i] = hz_value(pullin_table[i]);
          pull = gain_ref_pkg::pullin_search(ref_setup(c, 2), 0.0, half_min, fallback_half, half_need,
                                             bandwidths, pullin_fll);
          // Before the first status word the unit knows no period or sync
          if (!chan[c].has_status) begin
            pull.t = 1;
            pull.spacing = epoch / 2.0;
          end
          e.t_low = pull.t;
          e.t_high = pull.t;
          e.loop_mode = int'(ModeFll);
          e.fll_states = pullin_fll;
          if (chan[c].last_cn0 == 0 || pull.bw <= 0.0) begin
            no_loop(e);
          end else begin
            e.bn = pif((pullin_fll == 2) ? FormFll2 : FormFll1, pull.bw, real'(pull.t) * epoch, e,
                       pull.spacing);
            e.fll_bn = e.bn;
          end
        end
        int'(ChanModePllStart), int'(ChanModeAdaptive), int'(ChanModeReentry): begin
          bit holds = 0;
          e.uses_row = 1;
          if (chan[c].mode == int'(ChanModeAdaptive)) begin
            bit kalman = chan[c].kalman;
            real lb1 = real_log2(coef[row][kalman ? 2 : 0]);
            real mu1 = slope_value(coef[row][kalman ? 3 : 1]);
            real t = (2.0 ** (lb1 - mu1 * l)) / epoch;
            real ti, bn_hold;
            int n = pll_states;
            int request_low = clamp_t(t * (1.0 - 2.0 ** -12));
            int request_high = clamp_t(t * (1.0 + 2.0 ** -12));
            e.t_low = fit_t(request_low, chan[c].last_period, chan[c].last_synced, chan[c].last_pilot);
            e.t_high = fit_t(request_high, chan[c].last_period, chan[c].last_synced, chan[c].last_pilot);
            if (force_t > 0) begin
              e.t_low = force_t;
              e.t_high = force_t;
            end
            e.loop_mode = int'(ModePll);
            e.pll_states = n;
            e.kalman = kalman;
            ti = real'(e.t_low) * epoch;
            if (kalman) begin
              real bn_row = 2.0 ** (real_log2(coef[row][4]) + slope_value(coef[row][5]) * l);
              real k1, k3;
              riccati(c, n, ti, e.qa, cn0_hz, e);
              e.bn = 0.0;
              if (settle_ms(FormPll2, bn_row) > e.settle) e.settle = settle_ms(FormPll2, bn_row);
              // Equivalent bandwidth of the Kalman gains
              k1 = e.gc * ti / SamplePeriod;
              k3 = e.gr / (SamplePeriod * SamplePeriod);
              if (n >= 3) bn_hold = 0.7845 * ((k3 / ti) ** (1.0 / 3.0));
              else if (n == 2) bn_hold = 0.53 * $sqrt(e.gf / SamplePeriod / ti);
              else bn_hold = k1 / ti / 4.0;
            end else begin
              real bn = 2.0 ** (real_log2(coef[row][4]) + slope_value(coef[row][5]) * l);
              loop_form_e form = (n == 1) ? FormPll1 : (n == 2) ? FormPll2 : FormPll3;
              e.bn = pif(form, bn, ti, e);
              bn_hold = e.bn;
            end
            holds = gain_ref_pkg::holds(ref_setup(c, n), 0.0, ti, bn_hold);
            if (holds) assist(c, e, row, l, 0);
          end
          if (!holds) begin
            e.gc = 0.0;
            e.gf = 0.0;
            e.gr = 0.0;
            e.hf = 0.0;
            e.hr = 0.0;
            e.settle = 0.0;
            // The limit flag of a stopped Kalman solve goes with the set that stands in
            e.kalman = 0;
            entry = gain_ref_pkg::entry(ref_setup(c, start_pll), 0.0);
            if (entry.valid) begin
              e.t_low = entry.t;
              e.t_high = entry.t;
              e.loop_mode = int'(ModePll);
              e.pll_states = start_pll;
              e.bn = pif((start_pll == 1) ? FormPll1 : (start_pll == 2) ? FormPll2 : FormPll3, entry.bn,
                         real'(entry.t) * epoch, e);
              assist(c, e, row, l, 1);
            end else begin
              fallback_set(c, e, row, l, cn0_hz);
            end
          end
        end
        int'(ChanModeFallback): fallback_set(c, e, row, l, cn0_hz);
        int'(ChanModeLost): begin
          e.enable = 0;
          e.loop_mode = int'(ModeFll);
          e.dp = '0;
          e.di = '0;
        end
        default: e.send = 0;
      endcase
      return e;
    endfunction

    // State after a result was sent. Returns 1 when the set asks for a level check, which an
    // adaptive set does when its T differs from the previous one, because q_a follows T. A set
    // that a level check produced asks for none.
    function bit commit(gain_expect_t e, int t_seen, int level_seen);
      int c = e.chan;
      bit check_level = (e.mode == int'(ChanModeAdaptive)) && (t_seen != chan[c].t_prev) && !e.from_check;
      chan[c].t_prev = t_seen;
      if (e.uses_row) chan[c].qa_last = e.qa;
      chan[c].has_set = 1;
      chan[c].cn0_set = $rtoi(e.cn0);
      // Only sets that use a row move the channel's level
      if (e.uses_row) begin
        chan[c].has_level = 1;
        chan[c].level = level_seen;
      end
      return check_level;
    endfunction

    // A level check sends a full set only when the level it finds differs from the channel's
    function bit level_moves(int c, output gain_expect_t e);
      e = predict(c);
      e.from_check = 1;
      return e.send && !(chan[c].has_level && e.level == chan[c].level);
    endfunction

    // Start or handover
    function void start(chan_cmd_t cmd);
      int c = int'(cmd.chan);
      chan[c].active = 1;
      chan[c].gen = int'(cmd.gen);
      chan[c].band = int'(cmd.track.band);
      chan[c].last_cn0 = 0;
      chan[c].last_absent = 0;
      chan[c].last_false_lock = 0;
      clear_state(c);
    endfunction

    function void clear_state(int c);
      chan[c].mode = int'(ChanModePullIn);
      chan[c].t_prev = 1;
      chan[c].has_set = 0;
      chan[c].has_level = 0;
      chan[c].jerk_held = 0;
      chan[c].has_status = 0;
    endfunction

    function void stop(chan_cmd_t cmd);
      int c = int'(cmd.chan);
      chan[c].active = 0;
      chan[c].gen = int'(cmd.gen);
      chan[c].last_absent = 0;
      chan[c].last_false_lock = 0;
    endfunction

    function bit may_trigger(int c);
      return enable && chan[c].active && !chan[c].host;
    endfunction

    // A status word: stores it and tells whether it triggers a solve. A word
    // that only changes aid_on sets aid_check instead, for a level check.
    function bit status(gain_status_t s);
      int c = int'(s.chan);
      bit trigger, aid_moved;
      int diff;
      chan[c].aid_check = 0;
      if (!chan[c].active || int'(s.gen) != chan[c].gen) return 0;
      if (s.restart) clear_state(c);
      diff = int'(s.cn0) - chan[c].cn0_set;
      if (diff < 0) diff = -diff;
      trigger = s.restart || !chan[c].has_set || !chan[c].has_status
             || int'(s.mode) != chan[c].last_mode || s.synced != chan[c].last_synced
             || int'(s.period) != chan[c].last_period || diff > cn0_step
             || s.absent != chan[c].last_absent || s.false_lock != chan[c].last_false_lock;
      aid_moved = chan[c].has_status && s.aid_on != chan[c].last_aid_on;
      chan[c].aid_check = !trigger && aid_moved && may_trigger(c) &&
                          (s.mode == ChanModeAdaptive || s.mode == ChanModeFallback);
      chan[c].has_status = 1;
      chan[c].mode = int'(s.mode);
      chan[c].last_mode = int'(s.mode);
      chan[c].last_synced = s.synced;
      chan[c].last_period = int'(s.period);
      chan[c].last_aid_on = s.aid_on;
      chan[c].last_pilot = s.pilot;
      chan[c].last_absent = s.absent;
      chan[c].last_false_lock = s.false_lock;
      chan[c].last_cn0 = int'(s.cn0);
      if (s.mode == ChanModeIdle) return 0;
      return trigger && may_trigger(c);
    endfunction

    // An aided jerk: tells whether it triggers a solve
    function bit jerk(aid_jerk_t j);
      int c = int'(j.chan);
      if (!chan[c].active) return 0;
      chan[c].jerk_held = 1;
      chan[c].jerk = int'(j.jerk);
      return may_trigger(c) && (chan[c].mode == int'(ChanModeAdaptive) || chan[c].mode == int'(ChanModeFallback));
    endfunction
  endclass

endpackage
