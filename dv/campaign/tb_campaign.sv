// Monte Carlo campaigns of the adaptive channel model on the correlation-domain plant
module tb_campaign;

  import lgn_pkg::*;
  import trk_plant_pkg::*;
  import trk_model_pkg::*;
  import trk_adaptive_pkg::*;

  localparam longint unsigned PlantSeed = 64'd20261220;

  // One trial as the scenario sets it up
  typedef struct {
    string scenario;
    string option;
    int kind;
    real cn0;
    real start_err_hz;
    real seconds;
    longint unsigned seed;
    int osc;
    real jerk_hz_s2;
    real event_s;
    real event_value;
    real cn0_after;
    real dip_s;
    real dip_cn0;
    real fall_db_s;
    int fixed_t;
    real offset_hz;
    real freq_step;
    bit no_bits;
    bit sync;
    bit find_sync;
    bit quarter;
    int rows_t;
  } trial_t;

  ad_params_t base;
  int fd;
  int checks = 0;
  bit trace = 0;
  int failures = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("CHECK FAILED: %s", what);
    end
  endfunction

  // Option strings: key=value pairs separated by semicolons, applied over the reset values
  function automatic void apply_option(ref ad_params_t prm, input string option);
    string items[$];
    string item = "";
    for (int i = 0; i <= option.len(); i++) begin
      if (i == option.len() || option[i] == ";") begin
        if (item.len() > 0) items.push_back(item);
        item = "";
      end else item = {item, option[i]};
    end
    foreach (items[k]) begin
      string key = "";
      string value = "";
      bit in_value = 0;
      real v;
      for (int i = 0; i < items[k].len(); i++) begin
        if (!in_value && items[k][i] == "=") in_value = 1;
        else if (in_value) value = {value, items[k][i]};
        else key = {key, items[k][i]};
      end
      v = value.atoreal();
      case (key)
        "order": prm.entry_order = int'(v);
        "kalman": prm.entry_kalman = (v != 0.0);
        "entry_qa": prm.entry_qa = v;
        "entry_fll": prm.entry_fll = int'(v);
        "floor2": prm.cn0t_floor[2] = v;
        "floor3": prm.cn0t_floor[3] = v;
        "adaptive_floor": prm.adaptive_floor = (v != 0.0);
        "margin": prm.hold_margin_deg = v;
        "ksigma": prm.pld_k_sigma = v;
        "fll_fraction": prm.fll_fraction = v;
        "fll_sigma": prm.fll_sigma_max = v;
        "force_sigma": prm.force_sigma_max = v;
        "fl_products": prm.fl_products = (v != 0.0);
        "force_fll": prm.force_fll = int'(v);
        "fl_drops": prm.fl_drops = int'(v);
        "fl_shift": prm.false_lock_shift = int'(v);
        "fl_thr": prm.false_lock_thr = v / 65536.0;
        "fl_hysteresis": prm.false_lock_hysteresis = int'(v);
        "assist_fraction": prm.assist_fraction = v;
        "assist_sigma": prm.assist_sigma_max = v;
        "force_assist": prm.force_assist = (v != 0.0);
        "force_floor": prm.force_floor = v;
        "force_half": prm.force_half = int'(v);
        "fl_meter": prm.fl_meter = int'(v);
        "fl_step": prm.fl_step = int'(v);
        "fl_block": prm.fl_block = int'(v);
        "fl_start": prm.fl_start = (v != 0.0);
        "coast": prm.coast_absent = (v != 0.0);
        "presence_s": prm.presence_s = v;
        "presence_on": prm.presence_on = v;
        "presence_off": prm.presence_off = v;
        "half": prm.fallback_half_s = v;
        "half_min": prm.fallback_half_min_s = v;
        "bw_need": prm.fallback_bw_need = v;
        "need_rule": prm.fallback_need_rule = int'(v);
        "pullin_search": prm.pullin_search = int'(v);
        "adaptive_kalman": prm.adaptive_kalman = (v != 0.0);
        "pll_cn0": prm.pll_cn0 = v;
        "pld_shift": prm.pld_shift = int'(v);
        "pld_settle": prm.pld_settle = int'(v);
        "pld_on": prm.pld_on = v / 65536.0;
        "pld_off": prm.pld_off = v / 65536.0;
        "entry_t_max": prm.entry_t_max_s = v;
        "bn_max": prm.bn_max = v;
        "k_out": prm.k_out = v;
        "k_hold": prm.k_hold = v;
        "reentry_fails": prm.reentry_fails = int'(v);
        "pullin_before_valid": prm.pullin_before_valid = (v != 0.0);
        "pullin_half": prm.pullin_by_half = (v != 0.0);
        default: $fatal(1, "unknown option key %s", key);
      endcase
    end
  endfunction

  function automatic real wrap_half(real value);
    real v = value - $floor(value + 0.5);
    if (v > 0.25) v -= 0.5;
    if (v < -0.25) v += 0.5;
    return v;
  endfunction

  // Phase step in cycles at a time
  function automatic void phase_step(trk_trajectory traj, real time_s, real cycles);
    int last;
    traj.add_jerk(time_s, traj.jerk(time_s));
    last = traj.seg_time.size() - 1;
    traj.seg_phase[last] += cycles;
  endfunction

  function automatic ad_epoch_t epoch_of(trk_channel_plant plant, epoch_dump_t dump, bit pilot);
    ad_epoch_t ep;
    int tp = pilot ? TapPilotP : TapDataP;
    int th = pilot ? TapPilotHalf : TapDataHalf;
    int te = pilot ? TapPilotE : TapDataE;
    int tl = pilot ? TapPilotL : TapDataL;
    int op = pilot ? TapDataP : TapPilotP;
    int oh = pilot ? TapDataHalf : TapPilotHalf;
    for (int k = 0; k < 2; k++) begin
      ep.p[k] = plant.tap_value[tp][k];
      ep.h[k] = plant.tap_value[th][k];
      ep.e[k] = plant.tap_value[te][k];
      ep.l[k] = plant.tap_value[tl][k];
      ep.po[k] = plant.tap_value[op][k];
      ep.ho[k] = plant.tap_value[oh][k];
    end
    ep.index = longint'(dump.index);
    ep.epoch = longint'(plant.next_epoch - 1);
    ep.sec_index = pilot ? int'(dump.pilot.sec_index) : int'(dump.data.sec_index);
    ep.sec_chip = pilot ? dump.pilot.sec_chip : dump.data.sec_chip;
    return ep;
  endfunction

  // One trial, one row of the result file
  task automatic run_trial(trial_t tr);
    trk_channel_plant plant;
    trk_adaptive_chan chan;
    ad_params_t prm = default_params(tr.kind);
    chan_cmd_t cmd = '0;
    real doppler, nco_hz, true_rate;
    int sec_true = 0;
    int bit_offset;
    longint epochs;
    int held = 1;
    real max_phase = 0.0;
    real tail_sq = 0.0;
    int tail_n = 0;
    real t_drop = -1.0;
    real t_refuse = -1.0;
    real cn0_refuse = -1.0;
    real t_back = -1.0;
    real max_ferr_dip = 0.0;
    bit pilot = (tr.kind != 0);
    ad_mode_e last_mode;
    real cn0_now = tr.cn0;
    bit event_done = 0;
    real hold_bn = 0.0;
    bit hold_valid = 0;
    int t_step = tr.fixed_t;
    string step_mode = "-";
    real t_fixed = -1.0;
    bit stepped_off = 0;

    prm.jerk = tr.jerk_hz_s2 * prm.lambda;
    prm.osc = (tr.osc == 2) ? 1 : 0;
    if (tr.osc == 2) begin
      prm.h0 = 6.4e-20;
      prm.h_minus2 = 4.3e-23;
    end
    if (tr.osc == 0) begin
      prm.h0 = 0.0;
      prm.h_minus2 = 0.0;
    end
    apply_option(prm, tr.option);

    // Every row asks for the same T at every C/N0, as the tracking testbench writes them
    if (tr.rows_t > 0)
      for (int r = 0; r < 12; r++) begin
        ad_tables::pif_b1[r] = (real'(tr.rows_t) + 0.5) * prm.epoch_s;
        ad_tables::pif_mu1[r] = 0.0;
        ad_tables::kf_b1[r] = (real'(tr.rows_t) + 0.5) * prm.epoch_s;
        ad_tables::kf_mu1[r] = 0.0;
      end

    plant = new(0, tr.seed);
    plant.set_kind((tr.kind == 0) ? SignalGpsCa : (tr.kind == 1) ? SignalE1 : SignalL5);
    plant.set_cn0(tr.cn0, 1);
    bit_offset = int'(tr.seed % 64'd20);
    plant.bit_offset = (tr.kind == 0) ? bit_offset : 0;
    plant.fixed_bits = tr.no_bits;
    if (pilot) sec_true = int'(tr.seed % longint'(plant.pilot_sec.size()));
    doppler = -3000.0 + real'(tr.seed % 64'd997) * 6.0;
    plant.traj = new((tr.scenario == "hold") ? 0.0 : real'(tr.seed % 64'd100) / 100.0, doppler, 0.0, 0.0);
    // The jerk starts once the channel has had time to lock
    if (tr.jerk_hz_s2 != 0.0) plant.traj.add_jerk(3.0, tr.jerk_hz_s2);
    if (tr.osc != 0)
      plant.set_oscillator(prm.h0, prm.h_minus2, prm.carrier_hz, tr.seed);

    nco_hz = plant.traj.freq(0.0) - tr.start_err_hz;
    true_rate = plant.traj.rate(0.0);
    cmd.op = CmdStart;
    cmd.gen = 4'd1;
    cmd.start_index = sample_index_t'(6000);
    cmd.carr_freq = CarrFreqW'(longint'(nco_hz / SampleRate * Two48));
    cmd.carr_rate = CarrRateW'(longint'(true_rate / (SampleRate * SampleRate) * Two58));
    cmd.code_freq = CodeFreqW'(longint'(plant.chip_rate * Two48));
    plant.start(cmd, 0, sec_true);

    chan = new(prm);
    chan.start(real'(cmd.carr_freq) / Two48, real'(cmd.carr_rate) / Two58,
               real'(cmd.code_freq) / Two48, 6000);

    // Scenario set-up
    if (tr.scenario == "hold") begin
      ad_set_t set;
      chan.give_sync(pilot ? sec_true
                           : (20 - bit_offset) % 20);
      chan.cn0 = tr.cn0;
      chan.cn0_valid = 1;
      set = chan.entry_at(tr.fixed_t, 1);
      chan.cn0_valid = 0;
      chan.load_fixed(set.t, set.g, set.pll_states, set.fll_states, set.fll_spacing);
      hold_bn = set.pll_bn;
      hold_valid = set.valid;
    end
    if (tr.scenario == "claim") begin
      gain_values_t g = '{default: 0.0};
      chan.give_sync(pilot ? sec_true
                           : (20 - bit_offset) % 20);
      chan.load_fixed(tr.fixed_t, g, 2, 0, real'(tr.fixed_t) * prm.epoch_s / 2.0);
    end
    if (tr.scenario == "reentry" || tr.scenario == "dip" || (tr.scenario == "ramp" && !tr.find_sync)
        || tr.scenario == "weakhold" || tr.scenario == "jerk" || (tr.scenario == "flstep" && tr.sync))
      chan.give_sync(pilot ? sec_true
                           : (20 - bit_offset) % 20);

    last_mode = chan.mode;
    epochs = longint'(tr.seconds / prm.epoch_s + 0.5);
    for (longint k = 0; k < epochs + 1; k++) begin
      epoch_dump_t dump;
      ad_epoch_t ep;
      real freq, rate, code, t_now, phase;
      dump = plant.make_dump();
      if (dump.partial) continue;
      ep = epoch_of(plant, dump, pilot);
      t_now = real'(plant.next_epoch) * prm.epoch_s;

      // Truth
      phase = plant.last_phase_error;
      if (tr.scenario == "hold") begin
        real a = phase - $floor(phase + 0.5);
        if ((a < 0.0 ? -a : a) > max_phase) max_phase = (a < 0.0) ? -a : a;
        if (max_phase > 0.25) held = 0;
      end
      if (t_now > tr.seconds - 1.0) begin
        real v = 360.0 * wrap_half(phase);
        tail_sq += v * v;
        tail_n++;
      end

      // Events of the scenario
      if (!event_done && tr.event_s > 0.0 && t_now >= tr.event_s) begin
        event_done = 1;
        if (tr.scenario == "reentry" || tr.scenario == "jerk") begin
          phase_step(plant.traj, plant.sample_time(plant.next_first), tr.event_value);
          if (tr.freq_step != 0.0) plant.traj.add_step(plant.sample_time(plant.next_first) + 1.0e-6, tr.freq_step);
          cn0_now = tr.cn0_after;
          plant.set_cn0(cn0_now, 1);
        end else if (tr.scenario == "dip") begin
          cn0_now = tr.dip_cn0;
          plant.set_cn0(cn0_now, 1);
        end else if (tr.scenario == "flstep") begin
          // Exactly 1/(2T) at the epoch boundary, with the phase a quarter cycle back so that the
          // first interval after the step has the same mean phase as before it
          real t0 = plant.sample_time(plant.next_first);
          t_step = chan.active.t;
          step_mode = chan.mode.name();
          if (tr.quarter) phase_step(plant.traj, t0, -0.25);
          plant.traj.add_step(t0 + 1.0e-6, 0.5 / (real'(t_step) * prm.epoch_s));
        end else if (tr.scenario == "ramp") begin
          real t0 = plant.sample_time(plant.next_first);
          plant.traj.add_jerk(t0, tr.event_value / 0.01);
          plant.traj.add_jerk(t0 + 0.01, 0.0);
        end
      end
      if (tr.scenario == "dip" && event_done && cn0_now == tr.dip_cn0 && t_now >= tr.event_s + tr.dip_s) begin
        cn0_now = tr.cn0_after;
        plant.set_cn0(cn0_now, 1);
        max_ferr_dip = plant.last_freq_error * SampleRate;
      end
      if (tr.scenario == "weakhold" && t_now >= tr.event_s) begin
        real level = tr.cn0 - tr.fall_db_s * (t_now - tr.event_s);
        if (level < tr.cn0_after) level = tr.cn0_after;
        if (level != cn0_now) begin
          cn0_now = level;
          plant.set_cn0(cn0_now, 1);
        end
      end
      if (tr.scenario == "claim") begin
        // Open loop at a fixed offset from the signal
        if (k == 1) begin
          real f0 = (plant.traj.freq(0.0) - tr.offset_hz) / SampleRate;
          plant.take_real_update(longint'(dump.index) + UpdateDelay, f0, 0.0, plant.chip_rate);
        end
      end

      if (chan.take_epoch(ep, freq, rate, code) && tr.scenario != "claim")
        plant.take_real_update(longint'(dump.index) + UpdateDelay, freq, rate, code);

      if (trace && chan.count == 0 && chan.intervals > 0)
        $display("%0.3f %s T=%0d half=%0.1f pll=%0d bn=%0.2f fll=%0d bw=%0.2f cn0=%0.1f valid=%0d present=%0d claim=%0d fl=%0d hold=%0d ferr=%0.2f rerr=%0.1f phase=%0.1f",
                 t_now, chan.mode.name(), chan.active.t, 1.0e3 * chan.active.fll_spacing,
                 chan.active.pll_states, chan.active.pll_bn,
                 chan.active.fll_states, chan.active.fll_bw, chan.cn0, chan.cn0_valid, chan.present,
                 chan.claimed, chan.false_lock, chan.hold_state, plant.last_freq_error * SampleRate,
                 plant.traj.rate(t_now) - real'(plant.carr_rate_word) / Two58 * SampleRate * SampleRate,
                 360.0 * wrap_half(phase));
      if (chan.mode != last_mode) begin
        if (event_done && last_mode == AdAdaptive && t_drop < 0.0) t_drop = t_now;
        if (event_done && chan.mode == AdAdaptive && t_drop >= 0.0 && t_back < 0.0) t_back = t_now;
        if (tr.scenario == "weakhold" && last_mode == AdAdaptive && t_refuse < 0.0) begin
          t_refuse = t_now;
          cn0_refuse = cn0_now;
        end
        last_mode = chan.mode;
      end
      if (tr.scenario == "flstep" && event_done && t_fixed < 0.0) begin
        bit near = (plant.last_freq_error * SampleRate) ** 2 < (0.25 / (real'(t_step) * prm.epoch_s)) ** 2;
        if (!near) stepped_off = 1;
        if (stepped_off && near && chan.mode == AdAdaptive) t_fixed = t_now - tr.event_s;
      end
      if (tr.scenario == "hold" && !held) break;
    end

    // One row per trial
    $fdisplay(fd, "%s,%s,%0d,%0.2f,%0.2f,%0d,%0d,%0d,%0.4f,%0.3f,%0.3f,%0.3f,%0.3f,%0.3f,%0.3f,%s,%0d,%0d,%0d,%0d,%0d,%0.4f,%0.3f,%0.3f,%0.3f,%0.3f,%0.2f,%0.3f,%0.2f,%0d,%0.2f,%0.3f,%0d,%0d,%0.2f,%0d,%s,%0.3f,%0.2f,%0d,%0.3f",
              tr.scenario, tr.option, tr.kind, tr.cn0, tr.start_err_hz, tr.seed, tr.osc,
              $rtoi(real'((tr.rows_t > 0) ? tr.rows_t : t_step) * prm.epoch_s * 1.0e3 + 0.5),
              tr.offset_hz, chan.t_bit_sync, chan.t_sec_sync, chan.t_first_claim, chan.t_adaptive,
              chan.t_raised, chan.t_lost, chan.mode.name(), chan.fallbacks, chan.reentries,
              chan.claims, chan.intervals, chan.claim_intervals, chan.max_t,
              t_drop, t_back, t_refuse, cn0_refuse, plant.last_freq_error * SampleRate,
              (tail_n > 0) ? $sqrt(tail_sq / real'(tail_n)) : -1.0, max_ferr_dip, held,
              360.0 * max_phase, hold_bn, hold_valid, chan.active.t, tr.cn0_after, tr.sync,
              step_mode, t_fixed, chan.cn0, t_step, tr.event_s);
  endtask

  // The 30 dB-Hz jitter case of the tracking testbench: the floating-point loop and the
  // adaptive channel on a fixed set, on the plant seeds and start commands of that test
  task automatic check_jitter(int epochs_run);
    localparam int Channels = 16;
    localparam int SettleEpochs = 1000;
    loop_design_t d = trk_gain_design::correct_design(
        '{t: 20, mode: 1, pll_states: 3, fll_states: 0, pll_bn: 10.0, fll_bw: 0.0, dll_bn: 1.0,
          dll_states: 1, interval_s: 20.0e-3, fll_spacing_s: 10.0e-3, code_slope: 0.5,
          pll_goal: 10.0, fll_goal: 0.0, dll_goal: 1.0}, 1.02);
    gain_values_t g = trk_gain_design::design_values(d);
    real spread[2] = '{0.0, 0.0};
    int samples = 0;
    real jitter[2];
    for (int c = 0; c < Channels; c++) begin
      trk_channel_plant plants[2];
      trk_float_loop float_loop;
      trk_adaptive_chan chan;
      ad_params_t prm = default_params(0);
      chan_cmd_t cmd = '0;
      int offset = (7 * c) % 20;
      real sums[2][2];
      int count = 0;
      real nco_hz;
      for (int side = 0; side < 2; side++) begin
        plants[side] = new(c, PlantSeed);
        plants[side].set_kind(SignalGpsCa);
        plants[side].set_cn0(30.0, 1);
        plants[side].bit_offset = offset;
        plants[side].traj = new(0.05 * c, -2400.0 + 310.0 * c, 0.4 * real'(c % 4) - 0.6, 0.0);
        sums[side] = '{0.0, 0.0};
      end
      nco_hz = plants[0].traj.freq(0.0) - 0.5;
      cmd.op = CmdStart;
      cmd.chan = chan_t'(c);
      cmd.gen = 4'd1;
      cmd.start_index = sample_index_t'(6000 + 53 * c);
      cmd.carr_freq = CarrFreqW'(longint'(nco_hz / SampleRate * Two48));
      cmd.carr_rate = CarrRateW'(longint'(plants[0].traj.rate(0.0) / (SampleRate * SampleRate) * Two58));
      cmd.code_freq = CodeFreqW'(longint'(plants[0].chip_rate * Two48));
      for (int side = 0; side < 2; side++) plants[side].start(cmd, 0, 0);
      float_loop = new();
      float_loop.start(cmd);
      float_loop.load(d);
      chan = new(prm);
      chan.start(real'(cmd.carr_freq) / Two48, real'(cmd.carr_rate) / Two58,
                 real'(cmd.code_freq) / Two48, longint'(cmd.start_index));
      chan.give_sync((20 - offset) % 20);
      chan.load_fixed(20, g, 3, 0, 10.0e-3);
      for (int k = 0; k < epochs_run; k++) begin
        epoch_dump_t dump[2];
        real freq, rate, code;
        int n = 0;
        for (int side = 0; side < 2; side++) begin
          dump[side] = plants[side].make_dump();
        end
        if (dump[0].partial) continue;
        if (float_loop.take_epoch(plants[0].tap_value, longint'(dump[0].index),
                                  plants[0].is_bit_edge(plants[0].next_epoch), freq, rate, code))
          plants[0].take_real_update(longint'(dump[0].index) + UpdateDelay, freq, rate, code);
        if (chan.take_epoch(epoch_of(plants[1], dump[1], 0), freq, rate, code))
          plants[1].take_real_update(longint'(dump[1].index) + UpdateDelay, freq, rate, code);
        if (k > SettleEpochs) begin
          for (int side = 0; side < 2; side++) begin
            real v = 360.0 * wrap_half(plants[side].last_phase_error);
            sums[side][0] += v;
            sums[side][1] += v * v;
          end
          samples++;
          count++;
        end
      end
      for (int side = 0; side < 2; side++)
        spread[side] += sums[side][1] - sums[side][0] * sums[side][0] / real'(count);
    end
    for (int side = 0; side < 2; side++) jitter[side] = $sqrt(spread[side] / real'(samples));
    $display("jitter_30dbhz: 3-state PLL, T = 20 ms, BN = 10 Hz, 30 dB-Hz, %0d samples: floating-point loop %0.4f deg, adaptive channel on the same set %0.4f deg",
             samples, jitter[0], jitter[1]);
    $fdisplay(fd, "jitter,float,0,30,0.5,%0d,0,20,0,%0.4f,%0.4f", samples, jitter[0], jitter[1]);
    check(jitter[0] - jitter[1] < 0.01 && jitter[1] - jitter[0] < 0.01,
          $sformatf("adaptive channel jitter %0.4f deg against the floating-point loop's %0.4f deg",
                    jitter[1], jitter[0]));
  endtask

  initial begin
    string out = "campaign.csv";
    string scenario = "start";
    string option = "";
    string pif = "dv/gain/pif_table.csv";
    int seeds = 20;
    int seed0 = 1;
    trial_t tr;
    void'($value$plusargs("OUT=%s", out));
    void'($value$plusargs("SCENARIO=%s", scenario));
    void'($value$plusargs("OPTION=%s", option));
    void'($value$plusargs("PIF=%s", pif));
    void'($value$plusargs("SEEDS=%d", seeds));
    void'($value$plusargs("SEED0=%d", seed0));
    ad_tables::load_pif(pif);
    trace = $test$plusargs("TRACE");
    fd = $fopen(out, "a");
    if (fd == 0) $fatal(1, "cannot open %s", out);

    if (scenario == "jitter") begin
      int epochs_run = 20000;
      void'($value$plusargs("EPOCHS=%d", epochs_run));
      check_jitter(epochs_run);
    end else begin
      tr = '{scenario: scenario, option: option, kind: 0, cn0: 30.0, start_err_hz: 1.0,
             seconds: 10.0, seed: 1, osc: 1, jerk_hz_s2: 0.0, event_s: 0.0, event_value: 0.0,
             cn0_after: 30.0, dip_s: 0.0, dip_cn0: 15.0, fall_db_s: 0.0, fixed_t: 1,
             offset_hz: 0.0, freq_step: 0.0, no_bits: 0, sync: 0, find_sync: 0, quarter: 0, rows_t: 0};
      void'($value$plusargs("KIND=%d", tr.kind));
      void'($value$plusargs("CN0=%f", tr.cn0));
      void'($value$plusargs("ERR=%f", tr.start_err_hz));
      void'($value$plusargs("SECONDS=%f", tr.seconds));
      void'($value$plusargs("OSC=%d", tr.osc));
      void'($value$plusargs("JERK=%f", tr.jerk_hz_s2));
      void'($value$plusargs("EVENT=%f", tr.event_s));
      void'($value$plusargs("VALUE=%f", tr.event_value));
      void'($value$plusargs("AFTER=%f", tr.cn0_after));
      void'($value$plusargs("DIP=%f", tr.dip_s));
      void'($value$plusargs("DIPCN0=%f", tr.dip_cn0));
      void'($value$plusargs("FALL=%f", tr.fall_db_s));
      void'($value$plusargs("T=%d", tr.fixed_t));
      void'($value$plusargs("OFFSET=%f", tr.offset_hz));
      void'($value$plusargs("FSTEP=%f", tr.freq_step));
      tr.no_bits = $test$plusargs("NOBITS");
      tr.sync = $test$plusargs("SYNC");
      tr.find_sync = $test$plusargs("FINDSYNC");
      tr.quarter = $test$plusargs("QUARTER");
      void'($value$plusargs("ROWS_T=%d", tr.rows_t));
      for (int s = 0; s < seeds; s++) begin
        tr.seed = longint'(seed0 + s) * 64'd1000003;
        run_trial(tr);
        checks++;
      end
    end
    $fclose(fd);
    if (failures == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED checks=%0d failures=%0d", checks, failures);
    $finish;
  end

endmodule
