// Lock-step check of lgn_tracking's adaptive channels against the adaptive channel model
package trk_lockstep_pkg;

  import lgn_pkg::*;
  import trk_plant_pkg::*;
  import trk_model_pkg::*;
  import trk_adaptive_pkg::*;

  // Tolerances of the test plan
  localparam real Cn0Tol = 0.25;
  localparam real GainTol = 2.0 ** -6;
  localparam real SettleTolMs = 1.0;
  localparam real StepTol = 2.0 ** -6;
  localparam real FreqTolHz = 0.02;
  localparam real RateTolHz = 0.05;
  localparam real CodeTolHz = 0.01;
  localparam int SyncLag = 40;
  localparam int SetLag = 3;
  localparam int ShownMismatches = 6;
  localparam int MaxChannels = 64;

  // Adaptive channel parameters of every channel, kept up to date from the register writes
  ad_params_t template_prm[3];
  bit template_ready = 0;
  string unmodelled[$];

  function automatic void ensure_templates();
    if (template_ready) return;
    for (int k = 0; k < 3; k++) template_prm[k] = default_params(k);
    template_ready = 1;
  endfunction

  function automatic int field(logic [31:0] word, int low, int width);
    return int'((word >> low) & ((32'd1 << width) - 1));
  endfunction

  function automatic int states_field(int value, int zero_reads);
    if (value == 0) return zero_reads;
    if (value == 3) return 2;
    return value;
  endfunction

  // A gain word of the design as a real number
  function automatic real design_gain(lgn_track_pkg::gain_t g);
    int shift = 16 + int'(g.expo);
    real scale = 1.0;
    for (int k = 0; k < shift; k++) scale = scale / 2.0;
    return real'(g.mant) * scale;
  endfunction

  function automatic int chan_mode_of(ad_mode_e m);
    case (m)
      AdPullIn: return 1;
      AdStart: return 2;
      AdAdaptive: return 3;
      AdFallback: return 4;
      AdLost: return 5;
      AdReentry: return 6;
      default: return 0;
    endcase
  endfunction

  function automatic ad_mode_e ad_mode_of(int m);
    case (m)
      1: return AdPullIn;
      2: return AdStart;
      3: return AdAdaptive;
      4: return AdFallback;
      5: return AdLost;
      6: return AdReentry;
      default: return AdIdle;
    endcase
  endfunction

  function automatic bit near_rel(real got, real want, real rel, real abs_tol);
    real gap = got - want;
    real scale = (want < 0.0) ? -want : want;
    if (gap < 0.0) gap = -gap;
    return gap <= rel * scale + abs_tol;
  endfunction

  // Register writes of the global gain and lock blocks, as model parameters
  function automatic ad_params_t apply_register(ad_params_t prm, logic [RegAddrW-1:0] addr,
                                                logic [31:0] d, output bit known);
    known = 1;
    if (addr >= RegionGain && addr < RegionGain + 20'h400) begin
      int offset = int'(addr - RegionGain);
      if (offset >= 'h100) return prm;
      if (offset >= 'h70 && offset < 'h8C) begin
        prm.pullin_bw[(offset - 'h70) / 4 + 1] = gain_model_pkg::real_value(d);
        return prm;
      end
      case (offset)
        'h000: begin
          prm.osc = d[1];
          prm.adaptive_order = (field(d, 4, 2) == 0) ? 3 : field(d, 4, 2);
          prm.fallback_fll = states_field(field(d, 12, 2), 2);
          prm.adaptive_fll = states_field(field(d, 16, 2), 2);
          prm.pullin_fll = states_field(field(d, 20, 2), 2);
          prm.entry_order = (field(d, 24, 2) == 0) ? 3 : field(d, 24, 2);
          prm.entry_fll = (field(d, 30, 2) == 3) ? 2 : field(d, 30, 2);
        end
        'h004: prm.cn0_step = real'(field(d, 0, 10)) / 16.0;
        'h00C: prm.jerk = real'(field(d, 0, 16)) / 256.0;
        'h010: prm.qa_floor = gain_model_pkg::real_value(d);
        'h020: prm.pullin_bw[0] = gain_model_pkg::real_value(d);
        'h024: prm.bn_max = gain_model_pkg::real_value(d);
        'h028, 'h02C: ;
        'h030: begin
          prm.hold_margin_deg = real'(field(d, 0, 8)) / 16.0;
          prm.cn0t_floor[2] = real'(field(d, 8, 8)) / 16.0;
          prm.cn0t_floor[3] = real'(field(d, 16, 8)) / 16.0;
        end
        'h034: begin
          prm.fll_fraction = real'(field(d, 0, 8)) / 256.0;
          prm.fll_sigma_max = real'(field(d, 8, 8)) / 16.0;
          prm.fll_bw_min = real'(field(d, 16, 8)) / 16.0;
        end
        'h038: begin
          prm.assist_fraction = real'(field(d, 0, 8)) / 256.0;
          prm.assist_sigma_max = real'(field(d, 8, 8)) / 16.0;
          prm.force_assist = d[16];
          prm.force_fll = states_field(field(d, 20, 2), 2);
          prm.force_sigma_max = real'(field(d, 24, 8)) / 16.0;
        end
        'h03C: begin
          prm.fallback_half_min_s = real'(field(d, 0, 8)) * 1.0e-3;
          prm.fallback_bw_need = real'(field(d, 8, 8)) / 16.0;
        end
        'h090: prm.fallback_half_s = real'(field(d, 0, 8)) * 1.0e-3;
        'h094: prm.entry_qa = gain_model_pkg::real_value(d);
        'h098: if (prm.osc == 0) prm.h0 = gain_model_pkg::real_value(d);
        'h09C: if (prm.osc == 0) prm.h_minus2 = gain_model_pkg::real_value(d);
        'h0A0: if (prm.osc == 1) prm.h0 = gain_model_pkg::real_value(d);
        'h0A4: if (prm.osc == 1) prm.h_minus2 = gain_model_pkg::real_value(d);
        'h064, 'h068, 'h06C: ;
        default: known = 0;
      endcase
      return prm;
    end
    if (addr >= RegionLock && addr < RegionLock + 20'h100) begin
      case (int'(addr - RegionLock))
        'h00: ;
        'h04: begin
          int a = field(d, 0, 4);
          if (a < 1) a = 1;
          if (a > 10) a = 10;
          prm.cn0_window_s = real'(1 << a) * 1.0e-3;
          prm.cn0_settle_s = real'(field(d, 16, 12)) * 1.0e-3;
        end
        'h08: prm.pld_on = real'(field(d, 0, 16)) / 65536.0;
        'h0C: prm.pld_off = real'(field(d, 0, 16)) / 65536.0;
        'h10: begin
          int b = field(d, 0, 4);
          if (b < 1) b = 1;
          if (b > 8) b = 8;
          prm.pld_shift = b;
          prm.pld_settle = field(d, 8, 8);
        end
        'h14: begin
          prm.false_lock_thr = real'(field(d, 0, 16)) / 65536.0;
          prm.false_lock_shift = field(d, 16, 4);
        end
        'h18: prm.slip_thr = real'(field(d, 0, 16)) / 65536.0;
        'h1C: begin
          prm.bit_nb = field(d, 0, 8);
          prm.bit_mb = field(d, 8, 8);
        end
        'h20: begin
          prm.sec_w = (field(d, 0, 10) == 0) ? 1 : field(d, 0, 10);
          prm.sec_m = real'(field(d, 16, 10));
        end
        'h24: begin
          prm.pll_cn0 = real'(field(d, 0, 10)) / 16.0;
          prm.reentry_cn0 = real'(field(d, 16, 10)) / 16.0;
        end
        'h28: prm.lost_cn0 = real'(field(d, 0, 10)) / 16.0;
        'h2C: prm.pullin_time_s = real'(field(d, 0, 16)) * 1.0e-3;
        'h30: prm.lock_timeout_s = real'(field(d, 0, 16)) * 1.0e-3;
        'h34: prm.lost_time_s = real'(field(d, 0, 16)) * 1.0e-3;
        'h3C: prm.start_hold_s = real'(field(d, 0, 16)) * 1.0e-3;
        'h40: prm.start_timeout_s = real'(field(d, 0, 16)) * 1.0e-3;
        'h44: begin
          prm.k_pull = real'(field(d, 0, 8)) / 16.0;
          prm.k_hold = real'(field(d, 8, 8)) / 16.0;
          prm.k_out = real'(field(d, 16, 8)) / 16.0;
          prm.k_rehold = real'(field(d, 24, 8)) / 16.0;
        end
        'h48: prm.reentry_fails = field(d, 0, 4);
        'h4C: prm.pld_k_sigma = real'(field(d, 0, 8)) / 16.0;
        'h50: begin
          prm.presence_on = real'(field(d, 0, 10)) / 16.0;
          prm.presence_off = real'(field(d, 16, 10)) / 16.0;
        end
        'h60: begin
          prm.sec_watch = real'(field(d, 0, 12));
          prm.bit_watch = field(d, 16, 8);
        end
        'h54: prm.presence_s = real'((field(d, 0, 16) == 0) ? 1 : field(d, 0, 16)) * 1.0e-3;
        default: known = 0;
      endcase
      return prm;
    end
    known = 0;
    return prm;
  endfunction

  // Coefficient rows of the gain unit, shared by every channel
  function automatic void apply_coefficient(logic [RegAddrW-1:0] addr, logic [31:0] d);
    int offset = int'(addr - RegionGain);
    int r = (offset - 'h100) / 32;
    int w = ((offset - 'h100) % 32) / 4;
    real v = (w % 2 == 0) ? gain_model_pkg::real_value(d) : gain_model_pkg::slope_value(d);
    ad_tables::set_coefficient(r, w, v);
  endfunction

  // Kalman bit of each channel's GAIN_CHAN_CFG, which is written ahead of the start
  bit chan_kalman[int];

  function automatic int gain_channel_of(logic [RegAddrW-1:0] addr);
    if (addr < RegionGainChannel || addr >= RegionGainChannel + RegAddrW'(MaxChannels * 'h100)) return -1;
    if (((addr - RegionGainChannel) & 'hFF) != 0) return -1;
    return int'((addr - RegionGainChannel) >> 8);
  endfunction

  // Register writes seen on the bus, for the templates of channels started later
  function automatic void take_register(logic [RegAddrW-1:0] addr, logic [31:0] d);
    bit known;
    if (gain_channel_of(addr) >= 0) chan_kalman[gain_channel_of(addr)] = d[1];
    if (!((addr >= RegionGain && addr < RegionGain + 20'h400)
          || (addr >= RegionLock && addr < RegionLock + 20'h100))) return;
    ensure_templates();
    if (addr >= RegionGain + 20'h100 && addr < RegionGain + 20'h400) apply_coefficient(addr, d);
    for (int k = 0; k < 3; k++) template_prm[k] = apply_register(template_prm[k], addr, d, known);
    if (!known) unmodelled.push_back($sformatf("0x%05x", addr));
  endfunction

  // One epoch as received, with its transfer cycle and the lock status word of that cycle
  typedef struct {
    ad_epoch_t wiped;
    longint index;
    longint cycle;
    logic [31:0] word;
    bit period_end;
  } queued_epoch_t;

  typedef struct {
    longint cycle;
    lgn_track_pkg::gain_result_t result;
  } taken_result_t;

  // A false-lock step of the design or of the model, with the resolves it has waited
  typedef struct {
    int down;
    longint epoch;
    int age;
  } step_seen_t;

  // Counters of one kind of comparison
  typedef struct {
    int checked;
    int mismatched;
    int admissible;
  } tally_t;

  class trk_lockstep;
    int chan;
    int kind;
    bit pilot;
    int gen;
    bit probes;
    trk_adaptive_chan m;
    trk_adaptive_chan snap;
    queued_epoch_t open[$];
    taken_result_t results[$];
    string notes[$];

    // Interval closed at the last update, waiting for the design's mode at the next dump
    bit decision_open = 0;
    queued_epoch_t last_epoch;
    ad_set_t ran;
    bit ran_unit = 0;

    // The loop engine takes a new set only after an interval that closed on the last epoch
    // of a period, so elsewhere the set of the last interval runs on
    bit boundary = 1;
    int decided_mode;

    // Estimator words of the design
    bit have_words = 0;
    real last_words[3];

    // Set choices of the model: the last one and the one before it
    ad_set_t choice_prev;
    int since_change = 0;
    longint change_cycle = 0;
    int change_mode = 0;

    // Latest gain statuses
    lgn_track_pkg::gain_status_t status_now;
    lgn_track_pkg::gain_status_t status_before;
    bit result_since_status = 0;
    real cn0_since[$];
    int statuses = 0;
    int sync_apart = 0;
    bit mode_apart = 0;
    bit set_apart = 0;
    int sec_led = 0;
    bit bank_synced = 0;
    int updates = 0;
    bit absent_apart = 0;

    // Unwrapped epoch count
    bit have_epoch = 0;
    longint epoch_now;
    int raw_epoch;

    tally_t modes, sets, results_tally, nco, cn0, flags, syncs, presence, steps;

    // False-lock steps not yet paired, and the step that the last update took
    step_seen_t design_steps[$];
    step_seen_t model_steps[$];
    real update_step = 0.0;
    int transitions = 0;
    int intervals = 0;
    int stray_epochs = 0;
    int nco_skipped = 0;
    real worst_cn0 = 0.0;
    real worst_freq = 0.0;

    function new(int chan, int kind, bit pilot, int gen, bit probes);
      this.chan = chan;
      this.kind = kind;
      this.pilot = pilot;
      this.gen = gen;
      this.probes = probes;
      ensure_templates();
      m = new(template_prm[kind]);
      if (chan_kalman.exists(chan)) m.prm.adaptive_kalman = chan_kalman[chan];
      m.mark_near = 1;
      m.wipe_by_dump = 1;
      modes = '{default: 0};
      sets = '{default: 0};
      results_tally = '{default: 0};
      nco = '{default: 0};
      cn0 = '{default: 0};
      flags = '{default: 0};
      syncs = '{default: 0};
      presence = '{default: 0};
      steps = '{default: 0};
    endfunction

    // The first few mismatches of each kind go to the log
    int shown_of[string];
    function void note(string kind_name, string what);
      if (!shown_of.exists(kind_name)) shown_of[kind_name] = 0;
      if (shown_of[kind_name] < ShownMismatches)
        $display("lockstep: channel %0d %s: %s", chan, kind_name, what);
      shown_of[kind_name]++;
    endfunction

    function void start(chan_cmd_t cmd);
      m.start(real'($signed(cmd.carr_freq)) / Two48, real'($signed(cmd.carr_rate)) / Two58,
              real'(cmd.code_freq) / Two48, longint'(cmd.start_index));
      choice_prev = m.active;
    endfunction

    // A host secondary correction of the tracked component
    function void take_command(chan_cmd_t cmd);
      if (cmd.op == CmdSecCorrect && (pilot ? cmd.pilot_corr.valid : cmd.data_corr.valid)) m.host_sec_correct();
    endfunction

    // Registers written after the start reach the running model too
    function void take_register(logic [RegAddrW-1:0] addr, logic [31:0] d);
      bit known;
      if (gain_channel_of(addr) == chan) m.prm.adaptive_kalman = d[1];
      m.prm = apply_register(m.prm, addr, d, known);
    endfunction

    // Taps of the tracked component and of the other one
    function ad_epoch_t epoch_of(epoch_dump_t d);
      ad_epoch_t ep;
      int tp = pilot ? TapPilotP : TapDataP;
      int th = pilot ? TapPilotHalf : TapDataHalf;
      int te = pilot ? TapPilotE : TapDataE;
      int tl = pilot ? TapPilotL : TapDataL;
      int op = pilot ? TapDataP : TapPilotP;
      int oh = pilot ? TapDataHalf : TapPilotHalf;
      int step;
      ep.p = '{real'(d.acc[tp].i), real'(d.acc[tp].q)};
      ep.h = '{real'(d.acc[th].i), real'(d.acc[th].q)};
      ep.e = '{real'(d.acc[te].i), real'(d.acc[te].q)};
      ep.l = '{real'(d.acc[tl].i), real'(d.acc[tl].q)};
      ep.po = '{real'(d.acc[op].i), real'(d.acc[op].q)};
      ep.ho = '{real'(d.acc[oh].i), real'(d.acc[oh].q)};
      ep.index = longint'(d.index);
      step = int'(d.epoch) - raw_epoch;
      if (step < 0) step += 1 << EpochW;
      epoch_now = have_epoch ? epoch_now + longint'(step) : longint'(d.epoch);
      have_epoch = 1;
      raw_epoch = int'(d.epoch);
      ep.epoch = epoch_now;
      ep.sec_index = pilot ? int'(d.pilot.sec_index) : int'(d.data.sec_index);
      ep.sec_chip = pilot ? d.pilot.sec_chip : d.data.sec_chip;
      return ep;
    endfunction

    // A dump that the design took, with the lock status word of that cycle
    function void take_dump(epoch_dump_t d, logic [31:0] word, longint cycle);
      queued_epoch_t q;
      if (decision_open) resolve(word);

      // A bank index that the design's corrections aligned wipes the code at offset zero. The
      // bank keeps its flag through a clear of the lock unit, so only its rise counts.
      if (m.prm.sec_code && (pilot ? d.pilot.sec_sync : d.data.sec_sync) && !bank_synced
          && !m.host_pending && !m.host_corrected && !(m.sec_sync && m.sec_offset == 0)) begin
        if (m.sec_slips_left > 0) m.sec_offset = 0;
        else begin
          if (!m.sec_sync) sec_led++;
          m.give_sync(0);
        end
      end
      bank_synced = pilot ? d.pilot.sec_sync : d.data.sec_sync;
      q.wiped = m.epoch_front(epoch_of(d));
      q.index = longint'(d.index);
      q.word = word;
      q.cycle = cycle;
      // The loop's own sync follows the lock status word, because after a clear of the lock
      // unit the loop ignores the bank's flag
      if (pilot) q.period_end = !(word[4] && d.pilot.sec_sync) || int'(d.pilot.sec_index) == m.prm.period - 1;
      else q.period_end = !word[3] || m.period_phase(q.wiped.epoch) == m.prm.period - 1;
      open.push_back(q);
      if (!word[0] && open.size() >= ((word[15:8] == 0) ? 1 : int'(word[15:8]))) close_open_loop();
      if (!probes && m.cn0_valid && word[31:24] != 0) begin
        real gap = m.cn0 - real'(word[31:24]) / 4.0;
        real other = m.cn0_before_sync - real'(word[31:24]) / 4.0;
        if (gap < 0.0) gap = -gap;
        if (other < 0.0) other = -other;
        cn0.checked++;
        if (gap > Cn0Tol + 0.125 && other <= Cn0Tol + 0.125) cn0.admissible++;
        else begin
          if (gap > worst_cn0) worst_cn0 = gap;
          if (gap > Cn0Tol + 0.125) begin
            cn0.mismatched++;
            note("C/N0", $sformatf("epoch %0d: C/N0 %0.2f dB-Hz, model %0.2f", m.index_epoch, real'(word[31:24]) / 4.0, m.cn0));
          end
        end
      end
    endfunction

    // An interval of the open-loop set closes without an update, as after a start before the
    // first gain set and in Lost. The model runs it on a set with every gain zero, so that its
    // detectors, times and mode machine count the interval as the lock unit does.
    function void close_open_loop();
      ad_set_t coast = '{default: 0};
      real words[3];
      int last = open.size() - 1;
      coast.valid = 1;
      coast.open_loop = 1;
      coast.t = open.size();
      coast.ti = real'(coast.t) * m.prm.epoch_s;
      m.set_fll_spacing(coast);
      if (decision_open) resolve(open[last].word);
      intervals++;
      m.active.t = coast.t;
      m.count = 0;
      for (int k = 0; k < last; k++) begin
        real unused[3];
        if (m.take_wiped(open[k].wiped, unused[0], unused[1], unused[2])) stray_epochs++;
      end
      snap = new m;
      last_epoch = open[last];
      boundary = last_epoch.period_end;
      open.delete();
      m.active = coast;
      m.count = coast.t - 1;
      m.fll_slack = 0.0;
      void'(m.take_wiped(last_epoch.wiped, words[0], words[1], words[2]));
      ran = coast;
      ran_unit = 0;
      decided_mode = chan_mode_of(m.mode);
      decision_open = 1;
      choice_prev = m.active;
      since_change = 0;
    endfunction

    // The design's mode after the interval that closed last, its phase-lock and false-lock
    // flags. A difference where the model was within a threshold's tolerance is admissible.
    function void resolve(logic [31:0] word);
      int design_mode = int'(word[18:16]);
      bit near = m.near_presence || m.near_claim || m.near_hold || m.near_wait;
      decision_open = 0;
      modes.checked++;
      if (chan_mode_of(m.mode) != decided_mode || design_mode != decided_mode) transitions++;
      if (design_mode != chan_mode_of(m.mode)) begin
        if (near) modes.admissible++;
        else if (!mode_apart) begin
          modes.mismatched++;
          note("mode", $sformatf("interval to epoch %0d: mode %0d, model %s (claim %0d, lock time %0.3f s, FLL time %0.3f s, time in state %0.3f s, hold %0d, absent %0d, C/N0 %0.2f valid %0d)",
                         last_epoch.wiped.epoch, design_mode, m.mode.name(), m.claimed, m.lock_time,
                         m.fll_time, m.time_in_state, m.hold_state, m.present_known && !m.present,
                         m.cn0, m.cn0_valid));
        end
        mode_apart = !near;
        replay(design_mode);
      end else mode_apart = 0;
      flags.checked++;
      if (word[1] != m.claimed || word[2] != m.false_lock) begin
        if (word[1] != m.claimed && m.near_claim && word[2] == m.false_lock) flags.admissible++;
        else begin
          flags.mismatched++;
          note("flags", $sformatf("interval to epoch %0d: phase lock %0d false lock %0d, model %0d %0d",
                         last_epoch.wiped.epoch, word[1], word[2], m.claimed, m.false_lock));
        end
        if (word[1] && !m.claimed) begin
          m.claimed = 1;
          m.claimed_once = 1;
        end else if (!word[1] && m.claimed) begin
          m.claimed = 0;
          m.lock_time = 0.0;
        end
        m.false_lock = word[2];
      end

      // The lock status word has no strong flag, so it comes from the gain status of that update
      if (statuses > 0 && status_now.false_lock == word[2] && status_now.fl_strong != m.fl_strong) begin
        flags.mismatched++;
        note("flags", $sformatf("interval to epoch %0d: strong false lock %0d, model %0d",
                       last_epoch.wiped.epoch, status_now.fl_strong, m.fl_strong));
        m.fl_strong = status_now.fl_strong;
      end
      if (m.step_new != 0) model_steps.push_back('{down: (m.step_new < 0), epoch: last_epoch.wiped.epoch, age: 0});
      pair_steps();
      m.clear_near();
    endfunction

    // A false-lock step of the lock unit
    function void take_step(lgn_track_pkg::freq_step_t s);
      design_steps.push_back('{down: int'(s.down), epoch: m.index_epoch, age: 0});
    endfunction

    // Steps of the design and the model in order. The design's step of an interval leaves
    // before the next dump, and the model's is known when the interval resolves, so one that
    // stays unpaired over two resolves is a mismatch. A step of the design alone goes to the
    // model, which then runs on with it.
    function void pair_steps();
      while (design_steps.size() > 0 && model_steps.size() > 0) begin
        step_seen_t d = design_steps.pop_front();
        step_seen_t w = model_steps.pop_front();
        steps.checked++;
        if (d.down != w.down) begin
          steps.mismatched++;
          note("step", $sformatf("interval to epoch %0d: false-lock step down %0d, model down %0d", w.epoch, d.down, w.down));
          m.step_waiting = d.down ? -1 : 1;
        end
      end
      foreach (design_steps[k]) design_steps[k].age++;
      foreach (model_steps[k]) model_steps[k].age++;
      while (design_steps.size() > 0 && design_steps[0].age > 1) begin
        step_seen_t d = design_steps.pop_front();
        steps.checked++;
        steps.mismatched++;
        note("step", $sformatf("epoch %0d: false-lock step down %0d of the design, none in the model", d.epoch, d.down));
        m.step_waiting = d.down ? -1 : 1;
        m.step_block = 1 << m.prm.false_lock_shift;
      end
      while (model_steps.size() > 0 && model_steps[0].age > 1) begin
        step_seen_t w = model_steps.pop_front();
        steps.checked++;
        steps.mismatched++;
        note("step", $sformatf("interval to epoch %0d: false-lock step down %0d of the model, none in the design", w.epoch, w.down));
      end
    endfunction

    // Close the last interval again from the state before it, with the design's decision
    function void replay(int design_mode);
      real words[3];
      trk_adaptive_chan keep = m;
      ad_set_t own_choice = m.active;
      m = new snap;
      snap = keep;
      m.active = ran;
      m.count = ran.t - 1;
      m.fll_slack = own_slack(ran_unit, ran.t);
      m.forced_mode = int'(ad_mode_of(design_mode));
      void'(m.take_wiped(last_epoch.wiped, words[0], words[1], words[2]));
      m.forced_mode = -1;
      steer_words(words);

      // The design's branch moves the model's choice, which the set check then follows
      if (m.active.t != own_choice.t || (m.active.pll_states > 0) != (own_choice.pll_states > 0)) begin
        choice_prev = own_choice;
        since_change = 0;
        change_cycle = last_epoch.cycle;
        change_mode = chan_mode_of(m.mode);
      end
    endfunction

    function void steer_words(real words[3]);
      if (!have_words) return;
      m.f += last_words[0] - words[0];
      m.r += last_words[1] - words[1];
      m.w += last_words[2] - words[2];
    endfunction

    // A set of the gain unit in the model's terms
    function ad_set_t set_of_result(lgn_track_pkg::gain_set_t s, int bn);
      ad_set_t set = '{default: 0};
      set.valid = 1;
      set.t = int'(s.t);
      set.ti = real'(set.t) * m.prm.epoch_s;
      set.pll_states = (s.mode == lgn_track_pkg::ModePll) ? int'(s.pll_states) : 0;
      set.fll_states = int'(s.fll_states);
      set.pll_bn = (set.pll_states > 0) ? real'(bn) / 256.0 : 0.0;
      set.fll_bw = (set.pll_states > 0) ? 0.0 : real'(bn) / 256.0;
      set.fll_bn = set.fll_bw;
      set.g.gc = design_gain(s.gc);
      set.g.gf = design_gain(s.gf);
      set.g.gr = design_gain(s.gr);
      set.g.hf = design_gain(s.hf);
      set.g.hr = design_gain(s.hr);
      set.g.dp = design_gain(s.dp);
      set.g.di = design_gain(s.di);
      set.settle = real'(s.settle) * 1.0e-3;
      m.set_fll_spacing(set);
      return set;
    endfunction

    // With the gain probe the set check waits for the gain unit's answer to a change of mode,
    // a result of the new mode that arrived before the interval began. The solves of many
    // channels can take longer than the three intervals allowed otherwise.
    function bit answered(longint first_cycle);
      if (!probes) return 1;
      foreach (results[k])
        if (results[k].cycle > change_cycle && results[k].cycle < first_cycle
            && int'(results[k].result.mode) == change_mode) return 1;
      return 0;
    endfunction

    // The model's own set leads the design's by the solve and the pending slot, up to SetLag
    // intervals, and its FLL time with it
    function real own_slack(bit from_unit, int t);
      return from_unit ? 0.0 : real'(SetLag * t) * m.prm.epoch_s;
    endfunction

    // Candidates for the set that ran an interval of t epochs: the latest results of the gain
    // unit with that T that arrived before the interval began, then the model's own choice
    function void candidates(int t, longint first_cycle, bit at_boundary, ref ad_set_t sets[$],
                             ref bit from_unit[$]);
      ad_set_t own = m.active;
      lgn_track_pkg::gain_set_t kept[$];
      if (!at_boundary && ran_unit && ran.t == t) begin
        sets.push_back(ran);
        from_unit.push_back(1);
      end
      else for (int k = results.size() - 1; k >= 0 && sets.size() < 4; k--) begin
        lgn_track_pkg::gain_set_t s = results[k].result.set;
        bit seen = 0;
        if (int'(s.t) != t || !s.enable || results[k].cycle >= first_cycle) continue;
        foreach (kept[j]) if (kept[j] == s) seen = 1;
        if (seen) continue;
        kept.push_back(s);
        sets.push_back(set_of_result(s, int'(results[k].result.bn)));
        from_unit.push_back(1);
      end
      if (own.t != t) begin
        own.t = t;
        own.ti = real'(t) * m.prm.epoch_s;
        m.set_fll_spacing(own);
        m.gains_of(own);
      end
      sets.push_back(own);
      from_unit.push_back(0);
    endfunction

    // Gap of the model's words to the design's, in units of the tolerance, and its parts
    function real word_gap(real words[3], real got[3], ad_set_t set, real nu_rounding,
                           real fl_step, output real gap[3], output real step[3]);
      real scale[3] = '{SampleRate, SampleRate * SampleRate, SampleRate};
      real lsb = 2.0 ** -15;
      real tol[3];
      real worst = 0.0;
      tol[0] = FreqTolHz + ((set.g.gc + set.g.gf + set.g.hf) * lsb + set.g.hf * nu_rounding) * SampleRate;
      tol[1] = RateTolHz + ((set.g.gr + set.g.hr) * lsb + set.g.hr * nu_rounding) * SampleRate * SampleRate;
      tol[2] = CodeTolHz + (set.g.dp + set.g.di) * lsb * SampleRate;
      for (int k = 0; k < 3; k++) begin
        real ratio;
        gap[k] = (words[k] - got[k]) * scale[k];
        step[k] = (got[k] - last_words[k]) * scale[k];
        // The false-lock step is exact, so it widens no tolerance
        begin
          real loop_step = step[k] - ((k == 0) ? fl_step * scale[k] : 0.0);
          tol[k] += StepTol * ((loop_step < 0.0) ? -loop_step : loop_step);
        end
        ratio = ((gap[k] < 0.0) ? -gap[k] : gap[k]) / tol[k];
        if (ratio > worst) worst = ratio;
      end
      return worst;
    endfunction

    // An update of the design: the interval it closes runs through the model on the sets
    // that may have run it, newest first, and the model goes on with the first set whose
    // words are within the tolerance, or else the closest
    function void take_update(nco_update_t u);
      longint n_e = longint'(u.apply_index) - UpdateDelay;
      int last = -1;
      int t, best;
      ad_set_t choice, cands[$];
      bit from_unit[$];
      real got[3], best_ratio, gap[3], step[3];
      trk_adaptive_chan trials[$];
      longint first_cycle;
      real trial_words[$][3];
      update_step = 0.0;
      foreach (open[k]) if (open[k].index == n_e) last = k;
      if (last < 0) begin
        nco.checked++;
        nco.mismatched++;
        note("NCO", $sformatf("update for sample %0d without a dump of its own", n_e));
        return;
      end
      if (decision_open) resolve(open[last].word);
      while (last >= 200) begin
        void'(open.pop_front());
        last--;
        stray_epochs++;
      end
      t = last + 1;
      intervals++;
      choice = m.active;
      got[0] = real'(u.carr_freq) / Two48;
      got[1] = real'(u.carr_rate) / Two58;
      got[2] = real'(u.code_freq) / Two48;

      // Sums of the interval up to its last epoch, which each candidate then closes
      m.active.t = t;
      m.count = 0;
      for (int k = 0; k < last; k++) begin
        real unused[3];
        if (m.take_wiped(open[k].wiped, unused[0], unused[1], unused[2])) stray_epochs++;
      end
      snap = new m;
      last_epoch = open[last];
      first_cycle = open[0].cycle;
      for (int k = 0; k <= last; k++) void'(open.pop_front());
      candidates(t, first_cycle, boundary, cands, from_unit);
      boundary = last_epoch.period_end;
      best = 0;
      best_ratio = 1.0e30;
      foreach (cands[k]) begin
        trk_adaptive_chan trial = new snap;
        real words[3];
        real ratio;
        trial.active = cands[k];
        trial.count = t - 1;
        trial.fll_slack = own_slack(from_unit[k], t);
        void'(trial.take_wiped(last_epoch.wiped, words[0], words[1], words[2]));
        ratio = have_words ? word_gap(words, got, cands[k], trial.nu_rounding, trial.step_taken, gap, step) : 0.0;
        trials.push_back(trial);
        trial_words.push_back(words);
        if (ratio < best_ratio) begin
          best_ratio = ratio;
          best = k;
        end
        if (ratio <= 1.0) break;
      end
      m = trials[best];
      update_step = m.step_taken;
      ran = cands[best];
      ran_unit = from_unit[best];
      decided_mode = chan_mode_of(m.mode);
      decision_open = 1;

      // Interval length and loop mode against the model's choice, or the one before it while
      // the design's solve and pending slot catch up
      if (intervals > 1) sets.checked++;
      if (intervals > 1 && !(choice.t == t && (choice.pll_states > 0) == (ran.pll_states > 0))) begin
        if ((since_change <= SetLag || !answered(first_cycle)) && choice_prev.t == t
            && (choice_prev.pll_states > 0) == (ran.pll_states > 0))
          sets.admissible++;
        else if (!set_apart) begin
          set_apart = 1;
          sets.mismatched++;
          note("set", $sformatf("interval to epoch %0d: T %0d with %0d PLL states, model T %0d with %0d PLL states",
                                last_epoch.wiped.epoch, t, ran.pll_states, choice.t, choice.pll_states));
        end
      end
      if (intervals > 1 && choice.t == t && (choice.pll_states > 0) == (ran.pll_states > 0)) set_apart = 0;
      if (m.active.t != choice.t || m.active.pll_states != choice.pll_states) begin
        choice_prev = choice;
        since_change = 0;
        change_cycle = last_epoch.cycle;
        change_mode = chan_mode_of(m.mode);
      end else since_change++;

      // Words of the set that ran, within the tolerance of their step from the last update.
      // The first two intervals of a generation may run the set of the start, which no
      // result carries.
      updates++;
      if (!from_unit[best] || updates <= 2) nco_skipped++;
      else if (have_words && !u.aid_on) begin
        real ratio = word_gap(trial_words[best], got, ran, m.nu_rounding, m.step_taken, gap, step);
        nco.checked++;
        if ((gap[0] < 0.0 ? -gap[0] : gap[0]) > worst_freq) worst_freq = (gap[0] < 0.0) ? -gap[0] : gap[0];
        if (ratio > 1.0) begin
          nco.mismatched++;
          note("NCO", $sformatf("update at epoch %0d: frequency %0.4f Hz (step %0.4f), model off by %0.4f Hz; rate off by %0.4f Hz/s (step %0.4f); code off by %0.5f chip/s",
                                last_epoch.wiped.epoch, got[0] * SampleRate, step[0], gap[0], gap[1], step[1], gap[2]));
        end
      end

      // The model's estimator goes on from the design's words
      have_words = 1;
      last_words = got;
      steer_words(trial_words[best]);
    endfunction

    // Gain status: C/N0 against the model's meter, then the design's C/N0 for the gain rules;
    // sync, presence and false lock against the model's
    function void take_status(lgn_track_pkg::gain_status_t s);
      real design_cn0 = real'(s.cn0) / 16.0;
      bit model_absent = m.absent_reported;
      status_before = (statuses > 0) ? status_now : s;
      status_now = s;
      statuses++;
      result_since_status = 0;
      if (s.cn0 != 0 && m.cn0_valid) begin
        real gap = m.cn0 - design_cn0;
        if (gap < 0.0) gap = -gap;
        cn0.checked++;
        if (gap > Cn0Tol && m.cn0_before_sync - design_cn0 <= Cn0Tol
            && design_cn0 - m.cn0_before_sync <= Cn0Tol) cn0.admissible++;
        else begin
          if (gap > worst_cn0) worst_cn0 = gap;
          if (gap > Cn0Tol) begin
            cn0.mismatched++;
            note("C/N0", $sformatf("epoch %0d: C/N0 %0.3f dB-Hz, model meter %0.3f", m.index_epoch, design_cn0, m.cn0));
          end
        end
      end
      m.cn0 = design_cn0;
      if (s.cn0 != 0 && (cn0_since.size() == 0 || cn0_since[$] != design_cn0) && cn0_since.size() < 64)
        cn0_since.push_back(design_cn0);
      // A valid C/N0 can read 0, so the model keeps its own validity, which counts epochs
      if (s.cn0 != 0) m.cn0_valid = 1;

      // Once the design declares secondary sync it corrects the bank's index, so from then on
      // the dumps' own index wipes the code and the model's offset is zero. A declaration that
      // the model's watch has since cleared stays cleared until the design's own clear.
      if (m.prm.sec_code && s.synced && !(statuses > 1 && status_before.synced)
          && !m.host_pending && !m.host_corrected && !(m.sec_sync && m.sec_offset == 0)) begin
        if (!m.sec_sync) sec_led++;
        m.give_sync(0);
      end
      syncs.checked++;
      if (s.synced != m.synced()) begin
        sync_apart++;
        if (sync_apart > SyncLag) begin
          syncs.mismatched++;
          note("sync", $sformatf("epoch %0d: sync %0d, model %0d for %0d statuses", m.index_epoch, s.synced, m.synced(), sync_apart));
          if (s.synced) force_sync();
          else m.drop_sync();
          sync_apart = 0;
        end
      end else sync_apart = 0;

      presence.checked++;
      if (s.absent != model_absent && s.absent == (m.present_known && !m.present)) begin
        absent_apart = 0;
        m.absent_reported = s.absent;
      end else if (s.absent != model_absent) begin
        if (!absent_apart) begin
          if (m.near_reported) presence.admissible++;
          else begin
            presence.mismatched++;
            note("presence", $sformatf("epoch %0d: absent %0d, model %0d (level %0.2f dB-Hz)", m.index_epoch, s.absent, model_absent, m.pres_level));
          end
        end
        absent_apart = 1;
        m.absent_reported = s.absent;
        if (!m.pres_decided) begin
          m.present = !s.absent;
          m.present_known = 1;
        end
      end else absent_apart = 0;

      // Once the model has closed the interval of this status, the flag waits for the check at
      // the next dump, so that a difference is counted before the model takes the design's flag
      if (!decision_open && s.false_lock != m.false_lock) m.false_lock = s.false_lock;
    endfunction

    // Sync at the model's own best phase or offset
    function void force_sync();
      if (m.prm.sec_code) begin
        int best_o = 0;
        for (int o = 0; o < m.prm.period; o++) if (m.score[o] > m.score[best_o]) best_o = o;
        m.give_sync(best_o);
      end else begin
        int best_k = 0;
        for (int k = 0; k < m.prm.period; k++) if (m.hist[k] > m.hist[best_k]) best_k = k;
        m.give_sync(best_k);
      end
    endfunction

    // Expected set of a solve in a mode at a C/N0, on a copy of the model
    function ad_set_t expected(int chan_mode, real at_cn0, real margin_shift, bit t_snap = 1,
                               int false_lock = -1, int fl_strong = -1);
      trk_adaptive_chan work = new m;
      work.mark_near = 0;
      if (false_lock >= 0) work.false_lock = false_lock[0];
      if (fl_strong >= 0) work.fl_strong = fl_strong[0];
      work.prm.t_snap = t_snap;
      work.cn0 = at_cn0;
      work.cn0_valid = (at_cn0 > 0.0);
      work.prm.hold_margin_deg += margin_shift;
      work.entry_memo_cn0 = -100.0;
      work.fll_memo_cn0 = '{-100.0, -100.0};
      work.adaptive_cn0 = -100.0;
      work.mode = ad_mode_of(chan_mode);

      // The gain unit fits T to the sync of the status, which the model's may trail or lead
      if (statuses > 0 && status_now.synced != work.synced()) begin
        if (work.prm.sec_code) work.sec_sync = status_now.synced;
        else work.bit_sync = status_now.synced;
      end
      if (chan_mode == 5) begin
        ad_set_t lost = '{default: 0};
        lost.t = 1;
        return lost;
      end
      return work.solve_set(ad_mode_of(chan_mode));
    endfunction

    function string set_text(ad_set_t e);
      return $sformatf("T %0d PLL %0d BN %0.3f FLL %0d BW %0.3f settle %0.1f ms", e.t, e.pll_states,
                       e.pll_bn, e.fll_states, e.fll_bn, e.settle * 1.0e3);
    endfunction

    function bit set_matches(lgn_track_pkg::gain_result_t r, ad_set_t e, output string why);
      lgn_track_pkg::gain_set_t s = r.set;
      bit pll = e.pll_states > 0;
      real bn = pll ? e.pll_bn : e.fll_bn;
      bit lost = (r.mode == lgn_track_pkg::ChanModeLost);
      why = "";
      if (lost) begin
        if (s.enable) why = "lost set enabled";
        return why == "";
      end
      if (!s.enable) why = {why, " enable"};
      if (int'(s.t) != e.t) why = {why, " T"};
      if ((s.mode == lgn_track_pkg::ModePll) != pll) why = {why, " loop mode"};
      else if (pll && int'(s.pll_states) != e.pll_states) why = {why, " PLL states"};
      if (int'(s.fll_states) != e.fll_states) why = {why, " FLL states"};
      // The specification gives a Kalman set no bn of its own
      if (!(pll && e.kalman) && !near_rel(real'(r.bn) / 256.0, bn, GainTol, 1.0 / 256.0)) why = {why, " bn"};
      if (!near_rel(design_gain(s.gc), e.g.gc, GainTol, 0.0)) why = {why, " gc"};
      if (!near_rel(design_gain(s.gf), e.g.gf, GainTol, 0.0)) why = {why, " gf"};
      if (!near_rel(design_gain(s.gr), e.g.gr, GainTol, 0.0)) why = {why, " gr"};
      if (!near_rel(design_gain(s.hf), e.g.hf, GainTol, 0.0)) why = {why, " hf"};
      if (!near_rel(design_gain(s.hr), e.g.hr, GainTol, 0.0)) why = {why, " hr"};
      if (!near_rel(real'(s.settle), e.settle * 1.0e3, GainTol, SettleTolMs)) why = {why, " settle"};
      return why == "";
    endfunction

    // A gain result against the model's set for its mode at the C/N0 and false-lock flags of
    // the latest status. A solve reads the channel's state when it starts, so the first result
    // after a status may come from a solve that started before it, and the set at the status
    // before is admissible there. The same set with C/N0 or the hold margin a step either side,
    // at the C/N0 of the status before, or with T rounded down where the rule's T is within
    // 2^-12 of a whole number, is admissible.
    function void take_result(lgn_track_pkg::gain_result_t r, longint cycle);
      real base = real'(status_now.cn0) / 16.0;
      int fl_now = int'(status_now.false_lock);
      int strong_now = int'(status_now.fl_strong);
      bit first = !result_since_status;
      real others[7];
      string why, unused;
      ad_set_t want;
      result_since_status = 1;
      results.push_back('{cycle: cycle, result: r});
      if (results.size() > 16) void'(results.pop_front());
      results_tally.checked++;
      want = expected(int'(r.mode), base, 0.0, 1, fl_now, strong_now);
      if (set_matches(r, want, why)) begin
        cn0_since = '{base};
        return;
      end

      // The last alternative is the whole status before, flags included
      others = '{real'(status_before.cn0) / 16.0, base + 1.0 / 32.0, base - 1.0 / 32.0, base, base, base,
                 real'(status_before.cn0) / 16.0};
      for (int k = 0; k < 7; k++) begin
        bit whole = (k == 6);
        ad_set_t alt;
        if (whole && !(first && statuses > 1)) continue;
        alt = expected(int'(r.mode), others[k], (k == 3) ? 0.125 : (k == 4) ? -0.125 : 0.0, k != 5,
                       whole ? int'(status_before.false_lock) : fl_now,
                       whole ? int'(status_before.fl_strong) : strong_now);
        if (set_matches(r, alt, unused)) begin
          results_tally.admissible++;
          cn0_since = '{base};
          return;
        end
      end

      // The solve read the C/N0 of some status since the channel's last result
      foreach (cn0_since[k]) begin
        ad_set_t alt = expected(int'(r.mode), cn0_since[k], 0.0, 1, fl_now, strong_now);
        if (set_matches(r, alt, unused)) begin
          results_tally.admissible++;
          cn0_since = '{base};
          return;
        end
      end
      cn0_since = '{base};
      results_tally.mismatched++;
      note("result", $sformatf("gain result for mode %0d at C/N0 %0.3f: T %0d loop mode %0d PLL %0d FLL %0d bn %0.3f settle %0d; model %s; differ in%s",
                     r.mode, base, r.set.t, r.set.mode, r.set.pll_states, r.set.fll_states,
                     real'(r.bn) / 256.0, r.set.settle, set_text(want), why));
    endfunction

    function int mismatches();
      return modes.mismatched + sets.mismatched + results_tally.mismatched + nco.mismatched
             + cn0.mismatched + flags.mismatched + syncs.mismatched + presence.mismatched
             + steps.mismatched + design_steps.size() + model_steps.size();
    endfunction

    function string tally_text(string name, tally_t t);
      return $sformatf("%s %0d/%0d/%0d", name, t.checked, t.mismatched, t.admissible);
    endfunction

    function string report_line();
      return $sformatf("lockstep channel %0d: %0d intervals (%0d without a set of the gain unit, NCO not compared), %0d transitions, %0d secondary syncs first in the design; checked/mismatched/admissible: %s, %s, %s, %s, %s, %s, %s, %s, %s; %0d false-lock steps taken; worst C/N0 gap %0.3f dB-Hz, worst frequency gap %0.4f Hz",
                       chan, intervals, nco_skipped, transitions, sec_led, tally_text("modes", modes), tally_text("sets", sets),
                       tally_text("results", results_tally), tally_text("NCO", nco),
                       tally_text("C/N0", cn0), tally_text("flags", flags), tally_text("sync", syncs),
                       tally_text("presence", presence), tally_text("steps", steps), m.steps_taken, worst_cn0, worst_freq);
    endfunction
  endclass

endpackage
