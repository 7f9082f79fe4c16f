// lgn_tracking driven by the correlation-domain plant and checked against the loop model

// Keep the timescale. Without it the simulator's default unit rounds the #10ps
// sampling delays to zero. offer_dump then reads dump_ready_o before its own
// dump_valid has settled, takes a dump that the loop engine holds off as sent,
// and the dump is lost.
`timescale 1ns / 1ps

module tb_tracking;

  import lgn_pkg::*;
  import trk_plant_pkg::*;
  import trk_model_pkg::*;

  localparam int NumChannels = 64;
  localparam int UpdateBudget = 300;
  localparam longint unsigned PlantSeed = 64'd20261220;

  // Register map of tracking
  localparam logic [RegAddrW-1:0] GainCfgAddr = RegionTrackGlobal + 20'h000;
  localparam logic [RegAddrW-1:0] GainGcAddr = RegionTrackGlobal + 20'h004;
  localparam logic [RegAddrW-1:0] GainGfAddr = RegionTrackGlobal + 20'h008;
  localparam logic [RegAddrW-1:0] GainGrAddr = RegionTrackGlobal + 20'h00C;
  localparam logic [RegAddrW-1:0] GainHfAddr = RegionTrackGlobal + 20'h010;
  localparam logic [RegAddrW-1:0] GainHrAddr = RegionTrackGlobal + 20'h014;
  localparam logic [RegAddrW-1:0] GainDpAddr = RegionTrackGlobal + 20'h018;
  localparam logic [RegAddrW-1:0] GainDiAddr = RegionTrackGlobal + 20'h01C;
  localparam logic [RegAddrW-1:0] GainTakeAddr = RegionTrackGlobal + 20'h020;
  localparam logic [RegAddrW-1:0] GainDropAddr = RegionTrackGlobal + 20'h024;
  localparam logic [RegAddrW-1:0] TrackCfgOffset = 20'h00;
  localparam logic [RegAddrW-1:0] GainLoadOffset = 20'h04;
  localparam logic [RegAddrW-1:0] TrackStatusOffset = 20'h08;
  localparam logic [RegAddrW-1:0] GainEventsOffset = 20'h0C;
  localparam logic [RegAddrW-1:0] LockStatusOffset = 20'h10;

  // Lock status bits that the loop model predicts. Phase lock, false lock,
  // the mode-machine state and C/N0 come from the lock unit, which the model
  // does not cover.
  localparam logic [LockStatusW-1:0] LoopStatusBits = 32'h00F8_FFF9;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dump_valid = 1'b0;
  epoch_dump_t dump = '0;
  logic dump_ready;
  logic cmd_valid = 1'b0;
  chan_cmd_t cmd = '0;
  chan_cfg_t [NumChannels-1:0] cfg = '0;
  logic update_valid;
  nco_update_t update;
  logic [NumChannels-1:0][LockStatusW-1:0] lock_status;
  reg_req_t reg_req = '0;
  reg_rsp_t reg_rsp;
  logic stale_dump;
  logic mode_change;
  logic gain_limit;
  logic lock_event;
  logic aid_jerk_valid = 1'b0;
  lgn_track_pkg::aid_jerk_t aid_jerk = '0;
  chan_t sync_chan = '0;
  sync_view_t sync_view;

  always #1.302ns clk = ~clk;

  lgn_tracking #(
      .NumChannels(NumChannels)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dump_valid_i   (dump_valid),
      .dump_i         (dump),
      .dump_ready_o   (dump_ready),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .aid_jerk_valid_i(aid_jerk_valid),
      .aid_jerk_i     (aid_jerk),
      .update_valid_o (update_valid),
      .update_o       (update),
      .lock_status_o  (lock_status),
      .sync_chan_i    (sync_chan),
      .sync_view_o    (sync_view),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .stale_dump_o   (stale_dump),
      .mode_change_o  (mode_change),
      .gain_limit_o   (gain_limit),
      .lock_event_o   (lock_event)
  );

  // Test state
  string test_name = "loop_forms";
  string gain_file = "";
  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  longint watchdog_cycles = 2000000;

  trk_channel_plant plant[NumChannels];
  trk_loop_chan model[NumChannels];
  gen_t generation[NumChannels];
  longint cmd_cycle[NumChannels];
  chan_cmd_t start_cmd[NumChannels];
  longint last_dump_cycle[NumChannels];
  int sent_epochs[NumChannels];
  int target_epochs[NumChannels];

  typedef struct {
    prediction_t pred;
    longint dump_cycle;
    longint n_e;
    bit aid_on;
    longint aid_freq;
    longint aid_rate;
  } pending_check_t;

  pending_check_t expected[NumChannels][$];

  // Per-update records for the measurements
  int last_update_epoch[NumChannels];
  int matched_phase[NumChannels];
  int matched_freq[NumChannels];
  int updates_seen = 0;
  int worst_latency = 0;
  int worst_latency_chan = 0;
  int stale_pulses = 0;
  int mode_pulses = 0;
  int straddles = 0;
  int intervals_checked = 0;
  longint burst_first_cycle = 0;
  longint burst_last_cycle = 0;
  int update_mismatches = 0;
  int gain_limit_pulses = 0;
  bit model_loop = 0;

  // Channels run by the gain and lock units, checked against the plant's truth
  // instead of the loop model
  bit free_run[NumChannels];
  int free_updates[NumChannels];
  int free_corrections = 0;
  bit trace_adaptive = 0;
  int trace_chan = -1;
  int channel_count = NumChannels;
  bit scheduler_paused = 0;
  real forms_cn0 = 65.0;
  int assist_states = 2;
  int forms_epochs = 1500;
  real pullin_cn0 = 55.0;
  bit pullin_noise = 1;
  real false_lock_cn0 = 45.0;
  real assist_bw = 2.0;
  int jitter_epochs = 20000;

  // Plant truth per epoch, used by the measurements
  real phase_trace[NumChannels][$];
  real freq_trace[NumChannels][$];
  int epoch_of_end[NumChannels][longint];
  bit drop_epoch[NumChannels][int];
  int dropped_dumps = 0;
  int held_offers = 0;
  longint offer_cycle = 0;

  // Floating-point loops on their own copies of the plant
  trk_channel_plant float_plant[NumChannels];
  trk_float_loop float_loop[NumChannels];
  real float_phase[NumChannels][$];

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) $fatal(1, "watchdog: test %s passed %0d cycles", test_name, cycle);
  end

  // Event pulses
  always @(posedge clk) begin
    if (rst_n && stale_dump) stale_pulses++;
    if (rst_n && mode_change) mode_pulses++;
    if (rst_n && gain_limit !== 1'b0) gain_limit_pulses++;
  end

  // Register bus

  // Stimulus changes and handshakes are judged at the falling edge, a little after it,
  // so that neither simulator's ordering of processes at the rising edge matters.
  task automatic reg_access(bit write, logic [RegAddrW-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    int wait_cycles = 0;
    @(negedge clk);
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    #10ps;
    while (!reg_rsp.ready) begin
      @(negedge clk);
      #10ps;
      wait_cycles++;
      if (wait_cycles > 200) $fatal(1, "register access at 0x%05x never answered", addr);
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    @(negedge clk);
    reg_req <= '0;
  endtask

  // Offers one dump and returns the cycle in which it transferred
  task automatic offer_dump(epoch_dump_t offered, output longint taken_cycle);
    @(negedge clk);
    dump <= offered;
    dump_valid <= 1'b1;
    #10ps;
    offer_cycle = cycle;
    while (!dump_ready) begin
      @(negedge clk);
      #10ps;
    end
    taken_cycle = cycle;
    lockstep_dump(offered);
    @(negedge clk);
    dump_valid <= 1'b0;
  endtask

  task automatic reg_write(logic [RegAddrW-1:0] addr, logic [31:0] wdata);
    logic [31:0] unused;
    bit error;
    reg_access(1'b1, addr, wdata, unused, error);
    check(!error, $sformatf("write to 0x%05x answered SLVERR", addr));
  endtask

  task automatic reg_read(logic [RegAddrW-1:0] addr, output logic [31:0] rdata);
    bit error;
    reg_access(1'b0, addr, '0, rdata, error);
    check(!error, $sformatf("read of 0x%05x answered SLVERR", addr));
  endtask

  function automatic logic [RegAddrW-1:0] chan_addr(int c, logic [RegAddrW-1:0] offset);
    return RegionTrackChannel + RegAddrW'(c * 256) + offset;
  endfunction

  // Gain sets and channel configuration

  task automatic write_track_cfg(int c, bit pilot, int mode, bit bit_sync, int bit_period,
                                 int bit_phase);
    reg_write(chan_addr(c, TrackCfgOffset), {3'd0, 5'(bit_phase), 3'd0, 5'(bit_period), 7'd0,
                                             bit_sync, 2'd0, 2'(mode), 3'd0, pilot});
    model[c].pilot = pilot;
    model[c].mode_cfg = mode;
    model[c].bit_sync = bit_sync;
    model[c].bit_period = bit_period;
    model[c].bit_phase = bit_phase;
  endtask

  function automatic void log_gain_set(int c, gain_set_t set, loop_design_t plan);
    int fd;
    if (gain_file == "") return;
    fd = $fopen(gain_file, "a");
    if (fd == 0) begin
      check(0, $sformatf("cannot open %s", gain_file));
      return;
    end
    $fwrite(fd, "%s %0d %0d %0d %0d %0d %.9e %.9e %.6f %.6f %.6f %0d %.6f",
            test_name, c, plan.mode, plan.pll_states, plan.fll_states, plan.dll_states,
            plan.interval_s, plan.fll_spacing_s, plan.pll_goal, plan.fll_goal, plan.dll_goal,
            plan.t, plan.code_slope);
    $fwrite(fd, " %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
            set.gc.mantissa, set.gc.exponent, set.gf.mantissa, set.gf.exponent, set.gr.mantissa,
            set.gr.exponent, set.hf.mantissa, set.hf.exponent, set.hr.mantissa, set.hr.exponent,
            set.dp.mantissa, set.dp.exponent, set.di.mantissa, set.di.exponent);
    $fclose(fd);
  endfunction

  // Writes the staging set and loads it for a generation. The channel must be idle in the
  // loop engine, so that the load never meets a take of the same channel.
  task automatic load_gains(int c, gain_set_t set, int gen);
    set.gen = gen;
    reg_write(GainGcAddr, gain_word(set.gc));
    reg_write(GainGfAddr, gain_word(set.gf));
    reg_write(GainGrAddr, gain_word(set.gr));
    reg_write(GainHfAddr, gain_word(set.hf));
    reg_write(GainHrAddr, gain_word(set.hr));
    reg_write(GainDpAddr, gain_word(set.dp));
    reg_write(GainDiAddr, gain_word(set.di));
    reg_write(GainCfgAddr, gain_cfg_word(set));
    reg_write(chan_addr(c, GainLoadOffset), 32'(gen));
    model[c].load(set);
  endtask

  task automatic load_design(int c, loop_design_t plan, int gen);
    gain_set_t set = trk_gain_design::design_gains(plan);
    log_gain_set(c, set, plan);
    load_gains(c, set, gen);
  endtask

  // Gain designs of the tests, kept in a class so that the simulator compiles them once
  class test_plans;
    localparam real HostAim = 1.02;

    static function automatic loop_design_t make_design(int t, real epoch_s, int mode, int pll_states,
                                            real pll_bn, int fll_states, real fll_bw,
                                            int fll_segment);
      loop_design_t d;
      d.t = t;
      d.mode = mode;
      d.pll_states = pll_states;
      d.fll_states = fll_states;
      d.pll_bn = pll_bn;
      d.fll_bw = fll_bw;
      d.dll_bn = 1.0;
      d.dll_states = 1;
      d.interval_s = real'(t) * epoch_s;
      d.fll_spacing_s = real'(fll_segment) * epoch_s / 2.0;
      d.code_slope = 0.5;
      d.pll_goal = pll_bn;
      d.fll_goal = fll_bw;
      d.dll_goal = d.dll_bn;
      return d;
    endfunction

    // Gains that the fixed-gain host programs: the standard formulas with each design bandwidth
    // scaled so that the discrete loop lands 2% above its target, inside the 3% window
    static function automatic loop_design_t host_design(int t, real epoch_s, int mode, int pll_states,
                                                 real pll_bn, int fll_states, real fll_bw,
                                                 int fll_segment);
      return trk_gain_design::correct_design(make_design(t, epoch_s, mode, pll_states, pll_bn, fll_states, fll_bw,
                                        fll_segment), HostAim);
    endfunction

    // Every gain set a test programs, so that the bandwidth check sees exactly these
    static function automatic loop_design_t test_plan(string test, int k, int assist_states,
                                                      real assist_bw);
      int t_values[7] = '{1, 20, 4, 40, 5, 10, 8};
      case (test)
        "loop_forms": begin
          case (k)
            0: return host_design(1, 1.0e-3, 1, 1, 15.0, 0, 0.0, 1);
            1: return host_design(1, 1.0e-3, 1, 2, 15.0, 0, 0.0, 1);
            2: return host_design(1, 1.0e-3, 1, 3, 15.0, 0, 0.0, 1);
            3: return host_design(1, 1.0e-3, 0, 1, 0.0, 1, 4.0, 1);
            4: return host_design(1, 1.0e-3, 0, 1, 0.0, 2, 4.0, 1);
            default: return host_design(1, 1.0e-3, 1, 3, 15.0, assist_states, assist_bw, 1);
          endcase
        end
        "jerk_1ms": return host_design(1, 1.0e-3, 1, 3, 18.0, 0, 0.0, 1);
        "jerk_20ms": begin
          if (k == 0) return host_design(1, 1.0e-3, 1, 3, 18.0, 0, 0.0, 1);
          return host_design(20, 1.0e-3, 1, 3, 18.0, 0, 0.0, 20);
        end
        "false_lock": begin
          if (k == 0) return host_design(20, 1.0e-3, 1, 3, 10.0, 2, 4.0, 20);
          return host_design(20, 1.0e-3, 1, 3, 10.0, 0, 0.0, 20);
        end
        "fll_pullin": begin
          loop_design_t e1;
          if (k == 1) return host_design(1, 1.0e-3, 0, 1, 0.0, 2, 2.0, 1);
          // BOC(1,1) discriminator slope at 1/8-chip spacing
          e1 = make_design(1, 4.0e-3, 0, 1, 0.0, 2, 2.0, 1);
          e1.code_slope = (1.0 - 3.0 * 0.125) / 3.0;
          return trk_gain_design::correct_design(e1, HostAim);
        end
        "t_change": begin
          int t = t_values[k];
          if (t == 1) return host_design(1, 1.0e-3, 1, 3, 12.0, 2, 4.0, 1);
          return host_design(t, 1.0e-3, 1, 3, (t >= 20) ? 5.0 : 10.0, 2, 2.0, (t > 20) ? 20 : t);
        end
        "reentry": return host_design(40, 1.0e-3, 1, 3, 5.0, 2, 2.0, 20);
        "l5_data_host": begin
          if (k == 0) return host_design(1, 1.0e-3, 1, 3, 12.0, 2, 4.0, 1);
          return host_design(20, 1.0e-3, 1, 3, 5.0, 2, 2.0, 10);
        end
        "jitter_30dbhz": return host_design(20, 1.0e-3, 1, 3, 10.0, 0, 0.0, 20);
        "aid_toggle_515", "aid_rate_only", "aid_open_loop": return host_design(1, 1.0e-3, 1, 3, 18.0, 0, 0.0, 1);
        "aid_toggle_t20": return host_design(20, 1.0e-3, 1, 3, 10.0, 2, 4.0, 20);
      "lost_epochs": begin
        if (k == 0) return test_plan("loop_forms", 2, assist_states, assist_bw);
        if (k == 1) return test_plan("t_change", 2, assist_states, assist_bw);
        return test_plan("false_lock", 0, assist_states, assist_bw);
      end
        default: return host_design(1, 1.0e-3, 1, 3, 15.0, 2, 4.0, 1);
      endcase
    endfunction

    static function automatic int test_plan_count(string test);
      case (test)
        "loop_forms": return 6;
        "jerk_20ms", "false_lock", "fll_pullin", "l5_data_host": return 2;
      "lost_epochs": return 3;
        "t_change": return 7;
        default: return 1;
      endcase
    endfunction
  endclass

  function automatic void configure(int c, signal_kind_e kind);
    plant[c].set_kind(kind);
    cfg[c] = '0;
    cfg[c].band = (kind == SignalL5) ? BandL5 : BandL1;
    cfg[c].code_len = ChipW'(plant[c].code_len);
    cfg[c].early_spacing = SpacingW'(plant[c].early_spacing);
    cfg[c].very_early_spacing = SpacingW'(plant[c].very_early_spacing);
    cfg[c].code_ratio = CodeRatioW'($rtoi(plant[c].code_ratio * Two30 + 0.5));
    cfg[c].data.src = SrcLfsr;
    cfg[c].data.sec_len = SecLenW'(plant[c].data_sec.size());
    cfg[c].pilot.src = plant[c].pilot_on ? SrcLfsr : SrcOff;
    cfg[c].pilot.sec_len = SecLenW'(plant[c].pilot_sec.size());
    cfg[c].pilot.boc = plant[c].boc;
    cfg[c].data.boc = plant[c].boc;
    model[c].sec_len = plant[c].pilot_sec.size();
  endfunction

  // Channel commands

  // Generation a channel will have after the given number of commands, modulo 16
  function automatic int next_generation(int c, int steps);
    gen_t value = generation[c] + gen_t'(steps);
    return int'(value);
  endfunction

  task automatic send_cmd(chan_cmd_t command);
    int c = int'(command.chan);
    @(negedge clk);
    cmd <= command;
    cmd_valid <= 1'b1;
    cmd_cycle[c] = cycle;
    @(negedge clk);
    cmd_valid <= 1'b0;
    if (command.op == CmdStart) model[c].start(command);
    else if (command.op == CmdStop) model[c].stop(command);
  endtask

  // Starts a channel whose NCO begins freq_offset_hz away from the true frequency
  task automatic start_channel(int c, longint start_index, real freq_offset_hz,
                               int data_sec_offset, int pilot_sec_offset);
    chan_cmd_t command = '0;
    real nco_hz = plant[c].traj.freq(0.0) - freq_offset_hz;
    command.op = CmdStart;
    command.chan = chan_t'(c);
    command.gen = generation[c] + 4'd1;
    command.start_index = sample_index_t'(start_index);
    command.carr_freq = CarrFreqW'(longint'(nco_hz / SampleRate * Two48));
    command.carr_rate = CarrRateW'(longint'(plant[c].traj.rate(0.0) / (SampleRate * SampleRate)
                                         * Two58));
    command.code_freq = CodeFreqW'(longint'(plant[c].chip_rate * Two48));
    command.data.sec_index = '0;
    command.pilot.sec_index = '0;
    command.track = '{
        band: cfg[c].band,
        data_on: cfg[c].data.src != SrcOff,
        pilot_on: cfg[c].pilot.src != SrcOff,
        data_sec_len: cfg[c].data.sec_len,
        pilot_sec_len: cfg[c].pilot.sec_len
    };
    send_cmd(command);
    generation[c] = command.gen;
    start_cmd[c] = command;
    plant[c].start(command, data_sec_offset, pilot_sec_offset);
    sent_epochs[c] = 0;
    target_epochs[c] = 0;
    phase_trace[c].delete();
    freq_trace[c].delete();
    epoch_of_end[c].delete();
    last_update_epoch[c] = -1;
  endtask

  task automatic stop_channel(int c);
    chan_cmd_t command = '0;
    command.op = CmdStop;
    command.chan = chan_t'(c);
    command.gen = generation[c] + 4'd1;
    send_cmd(command);
    generation[c] = command.gen;
    plant[c].stop();
  endtask

  // Estimator commit of an open-loop interval, which sends nothing
  function automatic void commit_open(int c, pending_check_t entry);
    longint unused_freq, unused_rate, unused_code;
    model[c].estimate(entry.pred, entry.n_e, entry.aid_on, entry.aid_freq, entry.aid_rate, 0, 0,
                      0, 1, unused_freq, unused_rate, unused_code);
  endfunction

  function automatic bit awaiting_update(int c);
    for (int k = 0; k < expected[c].size(); k++)
      if (expected[c][k].pred.set.enable && expected[c][k].pred.gen == int'(generation[c])) return 1;
    return 0;
  endfunction

  // Magnitude candidates within one LSB
  function automatic void near_magnitudes(real value, ref longint values[$]);
    longint base = longint'(value);
    values.delete();
    for (longint k = base - 2; k <= base + 2; k++) begin
      real gap = real'(k) - value;
      if (gap < 0.0) gap = -gap;
      if (k >= 0 && gap <= 1.0) values.push_back(k);
    end
  endfunction

  // Update check against the model
  function automatic void check_update(nco_update_t got, longint at_cycle);
    int c = int'(got.chan);
    pending_check_t entry;
    int thetas[$], nus[$], codes[$];
    longint mags_e[$], mags_l[$];
    longint want_freq, want_rate, want_code;
    longint got_freq = longint'(got.carr_freq);
    longint got_rate = longint'(got.carr_rate);
    longint got_code = longint'({16'd0, got.code_freq});
    bit matched = 0;
    int latency;

    updates_seen++;
    if (c >= NumChannels) begin
      check(0, $sformatf("update for channel %0d", c));
      return;
    end
    if (adaptive_run) begin
      adaptive_update(got, at_cycle);
      return;
    end

    // Channels outside an adaptive run feed the lock-step check here
    void'(lockstep_update(got));

    if (free_run[c]) begin
      if (got.gen == generation[c]) free_updates[c]++;
      if (got.data_corr.valid || got.pilot_corr.valid) free_corrections++;
      plant[c].take_update(got);
      return;
    end

    // Updates of an old generation may leave only before the command
    if (int'(got.gen) != int'(generation[c])) begin
      // The command and an update of the old generation may cross on the same clock edge
      check(at_cycle <= cmd_cycle[c] + 1,
            $sformatf("channel %0d update of generation %0d (channel at %0d) at cycle %0d, after the command at %0d",
                      c, got.gen, generation[c], at_cycle, cmd_cycle[c]));
      while (expected[c].size() > 0 && expected[c][0].pred.gen != int'(got.gen))
        void'(expected[c].pop_front());
      if (expected[c].size() > 0) void'(expected[c].pop_front());
      return;
    end else begin
      while (expected[c].size() > 0 && expected[c][0].pred.gen != int'(got.gen))
        void'(expected[c].pop_front());
    end
    while (expected[c].size() > 0 && !expected[c][0].pred.set.enable)
      commit_open(c, expected[c].pop_front());
    if (expected[c].size() == 0) begin
      check(0, $sformatf("channel %0d unexpected update at cycle %0d", c, at_cycle));
      return;
    end
    entry = expected[c].pop_front();

    latency = int'(at_cycle - entry.dump_cycle);
    if (latency > worst_latency) begin
      worst_latency = latency;
      worst_latency_chan = c;
    end
    check(latency <= UpdateBudget, $sformatf("channel %0d update %0d cycles after its dump", c,
                                             latency));
    check(int'(got.gen) == entry.pred.gen, $sformatf("channel %0d update generation %0d, expected %0d",
                                                     c, got.gen, entry.pred.gen));
    check(longint'(got.apply_index) == entry.pred.apply_index,
          $sformatf("channel %0d apply index %0d, expected %0d", c, got.apply_index,
                    entry.pred.apply_index));
    check(got.aid_on == entry.aid_on, $sformatf("channel %0d aid_on %0d", c, got.aid_on));
    // The lock unit's secondary corrections ride on updates in host operation too, only for a
    // component with a secondary code and within its length
    check((!got.data_corr.valid || (start_cmd[c].track.data_sec_len >= 2 &&
                                    int'(got.data_corr.amount) < int'(start_cmd[c].track.data_sec_len))) &&
          (!got.pilot_corr.valid || (start_cmd[c].track.pilot_sec_len >= 2 &&
                                     int'(got.pilot_corr.amount) < int'(start_cmd[c].track.pilot_sec_len))),
          $sformatf("channel %0d secondary correction outside its code", c));

    // Discriminator outputs are known to one LSB, so try each within that window
    near_integers(entry.pred.phase_real, -16384, 16383, thetas);
    near_integers(entry.pred.freq_real, -32768, 32767, nus);
    near_magnitudes(discrim_mag(entry.pred.sums.ei, entry.pred.sums.eq), mags_e);
    near_magnitudes(discrim_mag(entry.pred.sums.li, entry.pred.sums.lq), mags_l);
    foreach (mags_e[a]) begin
      foreach (mags_l[b]) begin
        int code = discrim_code(mags_e[a], mags_l[b]);
        bit seen = 0;
        foreach (codes[k]) if (codes[k] == code) seen = 1;
        if (!seen) codes.push_back(code);
      end
    end
    if (codes.size() == 0) codes.push_back(0);

    foreach (thetas[a]) begin
      foreach (nus[b]) begin
        foreach (codes[k]) begin
          if (matched) continue;
          model[c].estimate(entry.pred, entry.n_e, entry.aid_on, entry.aid_freq, entry.aid_rate,
                            thetas[a], nus[b], codes[k], 0, want_freq, want_rate, want_code);
          if (want_freq == got_freq && want_rate == got_rate && want_code == got_code) begin
            matched = 1;
            model[c].estimate(entry.pred, entry.n_e, entry.aid_on, entry.aid_freq, entry.aid_rate,
                              thetas[a], nus[b], codes[k], 1, want_freq, want_rate, want_code);
            matched_phase[c] = thetas[a];
            matched_freq[c] = nus[b];
          end
        end
      end
    end
    if (!matched) begin
      update_mismatches++;
      model[c].estimate(entry.pred, entry.n_e, entry.aid_on, entry.aid_freq, entry.aid_rate,
                        thetas[0], nus[0], codes[0], 1, want_freq, want_rate, want_code);
      matched_phase[c] = thetas[0];
      matched_freq[c] = nus[0];
    end
    check(matched, $sformatf({"channel %0d epoch %0d update (freq %0d rate %0d code %0d), model ",
                              "(freq %0d rate %0d code %0d) with theta %f nu %f"}, c,
                             entry.pred.last_epoch, got_freq, got_rate, got_code, want_freq,
                             want_rate, want_code, entry.pred.phase_real, entry.pred.freq_real));

    // No interval straddles a bit edge once bit sync is declared. The end comes from the
    // update's own apply index; the start is the model's, which the exact match of the
    // words confirms, because it is the only way to tell an interval abandoned after a loss.
    if (!model[c].pilot && model[c].bit_sync
        && epoch_of_end[c].exists(longint'(got.apply_index) - UpdateDelay)) begin
      int period = (model[c].bit_period == 0) ? 1 : model[c].bit_period;
      int last = epoch_of_end[c][longint'(got.apply_index) - UpdateDelay];
      int first = entry.pred.first_epoch;
      int length = last - first + 1;
      bit ok = (last == entry.pred.last_epoch);
      if (length > 1) begin
        for (int e = first + 1; e <= last; e++)
          if (plant[c].is_bit_edge(e) && !(length >= period && plant[c].is_bit_edge(first))) ok = 0;
        if (length >= period && (!plant[c].is_bit_edge(first) || length % period != 0)) ok = 0;
        intervals_checked++;
        if (!ok) straddles++;
        check(ok, $sformatf("channel %0d interval of epochs %0d to %0d straddles a bit edge", c,
                            first, last));
      end
      last_update_epoch[c] = last;
    end
    if (trace_chan == c)
      $display("trace: channel %0d epoch %0d freq %0.4f Hz rate %0.4f Hz/s theta %0d nu %0d plant phase %0.4f cycle df %0.4f Hz code %0.4f chip",
               c, entry.pred.last_epoch, real'(got_freq) / Two48 * SampleRate,
               real'(got_rate) / Two58 * SampleRate * SampleRate, matched_phase[c],
               matched_freq[c], plant[c].last_phase_error, plant[c].last_freq_error * SampleRate,
               plant[c].last_code_error);

    // With +MODEL_LOOP the plant takes the model's own words, so the loop closes through the
    // model alone. That checks the plant, the model and a test's bounds without the RTL.
    if (model_loop) begin
      got.carr_freq = CarrFreqW'(want_freq);
      got.carr_rate = CarrRateW'(want_rate);
      got.code_freq = CodeFreqW'(want_code);
    end
    plant[c].take_update(got);
  endfunction

  always @(posedge clk) begin
    if (rst_n && update_valid) check_update(update, cycle);
  end

  // Sending epochs

  function automatic bit eligible(int c);
    if (adaptive_run) return adaptive_eligible(c);
    if (!plant[c].running || sent_epochs[c] >= target_epochs[c]) return 0;
    // A free-running channel waits out the update budget after each dump
    if (free_run[c]) return cycle - last_dump_cycle[c] > UpdateBudget + 20;
    if (awaiting_update(c)) begin
      if (cycle - last_dump_cycle[c] <= UpdateBudget + 20) return 0;
      check(0, $sformatf("channel %0d update missing %0d cycles after its dump", c,
                         cycle - last_dump_cycle[c]));
      for (int k = 0; k < expected[c].size(); k++)
        if (expected[c][k].pred.set.enable) expected[c][k].pred.gen = -1;
    end
    return 1;
  endfunction

  task automatic send_epoch(int c);
    epoch_dump_t next_dump;
    prediction_t pred;
    pending_check_t entry;
    bit closes;
    bit pushed = 0;

    if (adaptive_run) begin
      adaptive_epoch(c);
      return;
    end

    if (free_run[c]) begin
      next_dump = plant[c].make_dump();
      if (!next_dump.partial) freq_trace[c].push_back(plant[c].last_freq_error * SampleRate);
      offer_dump(next_dump, last_dump_cycle[c]);
      sent_epochs[c]++;
      return;
    end

    // Lock status once the previous epoch has left the loop engine
    if (!awaiting_update(c) && cycle - last_dump_cycle[c] > 100 && sent_epochs[c] > 1) begin
      check((lock_status[c] & LoopStatusBits) == model[c].lock_word(),
            $sformatf("channel %0d lock status 0x%04x, model 0x%04x", c, lock_status[c],
                      model[c].lock_word()));
    end

    next_dump = plant[c].make_dump();

    // A dump lost at a full dump FIFO never reaches tracking
    if (!next_dump.partial && drop_epoch[c].exists(int'(next_dump.epoch))) begin
      dropped_dumps++;
      sent_epochs[c]++;
      return;
    end
    if (!next_dump.partial) begin
      phase_trace[c].push_back(plant[c].last_phase_error);
      freq_trace[c].push_back(plant[c].last_freq_error * SampleRate);
      epoch_of_end[c][longint'(next_dump.index)] = int'(next_dump.epoch);
    end
    closes = model[c].take_dump(next_dump, pred);
    if (closes) begin
      entry.pred = pred;
      entry.n_e = longint'(next_dump.index);
      entry.aid_on = next_dump.aid_on;
      entry.aid_freq = longint'(next_dump.aid_freq);
      entry.aid_rate = longint'(next_dump.aid_rate);
      if (!pred.set.enable) last_update_epoch[c] = pred.last_epoch;
      if (!pred.set.enable && expected[c].size() == 0) begin
        commit_open(c, entry);
      end else begin
        expected[c].push_back(entry);
        pushed = 1;
      end
    end

    // Offers met while the channel's previous dump is 4 or 8 cycles into the loop engine
    begin
      longint previous = last_dump_cycle[c];
      offer_dump(next_dump, last_dump_cycle[c]);
      if (sent_epochs[c] > 0 && (offer_cycle - previous == 4 || offer_cycle - previous == 8))
        held_offers++;
    end
    if (trace_chan == c)
      $display("trace: cycle %0d dump channel %0d generation %0d epoch %0d index %0d closes %0d",
               cycle, c, next_dump.gen, next_dump.epoch, next_dump.index, closes);
    if (pushed) expected[c][$].dump_cycle = last_dump_cycle[c];
    if (burst_first_cycle == 0) burst_first_cycle = last_dump_cycle[c];
    burst_last_cycle = last_dump_cycle[c];
    sent_epochs[c]++;
  endtask

  // Next channel allowed to dump, round robin from a given channel, or -1
  function automatic int pick_channel(int first);
    for (int k = 0; k < channel_count; k++) begin
      int candidate = (first + k) % channel_count;
      if (eligible(candidate)) return candidate;
    end
    return -1;
  endfunction

  function automatic bit plant_busy();
    for (int c = 0; c < channel_count; c++)
      if (plant[c].running && sent_epochs[c] < target_epochs[c]) return 1;
    return 0;
  endfunction

  // The one process that offers dumps; tests only set target epoch counts
  initial begin : scheduler
    int next;
    int c;
    next = 0;
    wait (rst_n);
    forever begin
      c = scheduler_paused ? -1 : pick_channel(next);
      if (c < 0) begin
        @(negedge clk);
      end else begin
        next = c + 1;
        send_epoch(c);
      end
    end
  end

  // Waits until every started channel has reached its target epoch count
  task automatic run_plant();
    @(posedge clk);
    while (plant_busy()) @(posedge clk);
    drain();
  endtask

  // Waits for the updates still owed
  task automatic drain();
    int waited = 0;
    bit owed = 1;
    while (owed && waited < UpdateBudget + 50) begin
      owed = 0;
      for (int c = 0; c < channel_count; c++) if (awaiting_update(c)) owed = 1;
      @(posedge clk);
      waited++;
    end
    for (int c = 0; c < channel_count; c++) begin
      check(!awaiting_update(c), $sformatf("channel %0d update still owed after the run", c));
      while (expected[c].size() > 0) begin
        if (!expected[c][0].pred.set.enable) commit_open(c, expected[c][0]);
        void'(expected[c].pop_front());
      end
    end
  endtask

  task automatic run_epochs(int c, int epochs);
    target_epochs[c] = sent_epochs[c] + epochs;
  endtask

  // Waits until a channel has nothing in the loop engine
  task automatic settle(int c);
    while (awaiting_update(c) || cycle - last_dump_cycle[c] < 100) @(posedge clk);
  endtask

  // Measurements on the plant truth

  function automatic real wrap_half(real value);
    real v = value - $floor(value + 0.5);
    if (v > 0.25) v -= 0.5;
    if (v < -0.25) v += 0.5;
    return v;
  endfunction

  function automatic real mean_phase_deg(int c, int first, int last);
    real sum = 0.0;
    int n = 0;
    for (int k = first; k <= last && k < phase_trace[c].size(); k++) begin
      sum += wrap_half(phase_trace[c][k]);
      n++;
    end
    return (n == 0) ? 0.0 : 360.0 * sum / real'(n);
  endfunction

  function automatic real max_abs_phase_deg(int c, int first, int last);
    real worst = 0.0;
    for (int k = first; k <= last && k < phase_trace[c].size(); k++) begin
      real v = 360.0 * wrap_half(phase_trace[c][k]);
      if (v < 0.0) v = -v;
      if (v > worst) worst = v;
    end
    return worst;
  endfunction

  function automatic real rms_phase_deg(int c, int first, int last);
    real sum = 0.0;
    int n = 0;
    for (int k = first; k <= last && k < phase_trace[c].size(); k++) begin
      real v = 360.0 * wrap_half(phase_trace[c][k]);
      sum += v * v;
      n++;
    end
    return (n == 0) ? 1.0e9 : $sqrt(sum / real'(n));
  endfunction

  function automatic real mean_abs_freq(int c, int first, int last);
    real sum = 0.0;
    int n = 0;
    for (int k = first; k <= last && k < freq_trace[c].size(); k++) begin
      sum += (freq_trace[c][k] < 0.0) ? -freq_trace[c][k] : freq_trace[c][k];
      n++;
    end
    return (n == 0) ? 1.0e9 : sum / real'(n);
  endfunction

  function automatic real final_freq_error(int c, int epochs);
    int size = freq_trace[c].size();
    return mean_abs_freq(c, size - epochs, size - 1);
  endfunction

  // Tests

  // Each PLL and FLL form closes on its own channel
  function automatic real mean_freq(int c, int epochs);
    real sum = 0.0;
    int size = freq_trace[c].size();
    for (int k = size - epochs; k < size; k++) sum += freq_trace[c][k];
    return sum / real'(epochs);
  endfunction

  task automatic test_loop_forms();
    loop_design_t d[8];
    real offset_hz[8] = '{1.0, 1.0, 1.0, 20.0, 20.0, 20.0, 1.0, 1.0};
    for (int k = 0; k < 6; k++) d[k] = test_plans::test_plan("loop_forms", k, assist_states, assist_bw);

    // Zero power and accumulators at their 24-bit limits, on the 3-state PLL
    d[6] = d[2];
    d[7] = d[2];
    for (int c = 0; c < 8; c++) begin
      configure(c, SignalGpsCa);
      plant[c].set_cn0(forms_cn0, 1);
      // Single-state loops have a standing error under a ramp, so they see none
      plant[c].traj = new(0.2, 1200.0 + 10.0 * c, (c == 0 || c == 3) ? 0.0 : 20.0, 0.0);
      if (c == 6) begin
        plant[c].noise_on = 0;
        plant[c].amplitude = 0.0;
      end
      if (c == 7) begin
        plant[c].noise_on = 0;
        plant[c].amplitude = 400.0;
      end
      write_track_cfg(c, 0, d[c].mode, 0, 20, 0);
      load_design(c, d[c], next_generation(c, 1));
      start_channel(c, 1000 + 37 * c, offset_hz[c], 0, 0);
      run_epochs(c, (c < 6) ? forms_epochs : 200);
    end
    run_plant();
    for (int c = 0; c < 6; c++) begin
      real rms = rms_phase_deg(c, forms_epochs - 200, forms_epochs - 1);
      real bias = mean_freq(c, (d[c].mode == 0) ? 800 : 200);
      $display("loop_forms: channel %0d mode %0d PLL %0d FLL %0d: rms phase %0.2f deg, worst %0.2f deg, mean df %0.3f Hz",
               c, d[c].mode, d[c].pll_states, d[c].fll_states, rms,
               max_abs_phase_deg(c, forms_epochs - 200, forms_epochs - 1), bias);
      if (d[c].mode == 1) check(rms < 15.0, $sformatf("channel %0d not phase locked (rms %0.2f deg)", c, rms));
      check(bias < 1.0 && bias > -1.0, $sformatf("channel %0d mean frequency error %0.3f Hz", c, bias));
    end
    $display("loop_forms: zero-power channel ends %0.3f Hz off, saturated channel rms phase %0.2f deg",
             mean_freq(6, 20), rms_phase_deg(7, 100, 199));
  endtask

  // Third-order PLL under 98 m/s^3 jerk, steady-state phase error
  task automatic test_jerk(int t_epochs, bit pass_criterion, string plan_name);
    loop_design_t d1, dt;
    real jerk = 98.0 / L1Wavelength;
    real error_deg;
    int total;
    int lost;
    configure(0, SignalGpsCa);
    plant[0].amplitude = 20.0;
    plant[0].noise_on = 0;
    plant[0].fixed_bits = 1;
    plant[0].traj = new(0.0, 500.0, 0.0, jerk);
    d1 = test_plans::test_plan(plan_name, 0, assist_states, assist_bw);
    write_track_cfg(0, 0, 1, 1, 20, 0);
    load_design(0, d1, next_generation(0, 1));
    start_channel(0, 5000, 0.0, 0, 0);
    if (t_epochs == 1) begin
      total = 900;
      run_epochs(0, total);
      run_plant();
      error_deg = mean_phase_deg(0, 600, total - 1);
    end else begin
      dt = test_plans::test_plan(plan_name, 1, assist_states, assist_bw);
      run_epochs(0, 40);
      run_plant();
      settle(0);
      load_design(0, dt, int'(generation[0]));
      total = 2000;
      run_epochs(0, total - 40);
      run_plant();
      error_deg = mean_phase_deg(0, 1400, total - 2);
    end
    $display("jerk: T = %0d ms, BN = 18 Hz, 98 m/s^3: steady-state phase error %0.2f deg (target 15.35 deg within 10%%, %s)",
             t_epochs, error_deg, pass_criterion ? "pass criterion" : "reported only");
    $display("jerk: worst phase over the last 300 epochs %0.2f deg", max_abs_phase_deg(0, total - 300, total - 2));

    // The trace is not wrapped, so a slip shows as a phase error past 90 deg
    lost = -1;
    for (int k = 0; k < phase_trace[0].size() && lost < 0; k++)
      if (phase_trace[0][k] > 0.25 || phase_trace[0][k] < -0.25) lost = k;
    if (lost < 0) $display("jerk: phase error within 90 deg over all %0d epochs", phase_trace[0].size());
    else $display("jerk: phase error past 90 deg from epoch %0d on, lock lost", lost);

    if (pass_criterion) begin
      real magnitude = (error_deg < 0.0) ? -error_deg : error_deg;
      check(lost < 0, $sformatf("jerk run lost lock at epoch %0d", lost));
      check(magnitude > 0.9 * 15.35 && magnitude < 1.1 * 15.35,
            $sformatf("jerk steady-state error %0.2f deg outside 13.82 to 16.89 deg", error_deg));
    end else begin
      check(phase_trace[0].size() >= total - 2, "jerk run produced its epochs");
    end
  endtask

  // The 180-degree false lock at df = 1/(2T), with and without the FLL assist
  task automatic test_false_lock();
    loop_design_t assisted, pll_only;
    assisted = test_plans::test_plan("false_lock", 0, assist_states, assist_bw);
    pll_only = test_plans::test_plan("false_lock", 1, assist_states, assist_bw);
    for (int c = 0; c < 2; c++) begin
      configure(c, SignalGpsCa);
      plant[c].set_cn0(false_lock_cn0, 1);
      plant[c].bit_offset = 0;
      plant[c].traj = new(0.0, 800.0, 0.0, 0.0);
      write_track_cfg(c, 0, 1, 1, 20, 0);
      start_channel(c, 3000 + 11 * c, 25.0, 0, 0);
      load_design(c, (c == 0) ? assisted : pll_only, int'(generation[c]));
      run_epochs(c, 2000);
    end
    mode_pulses = 0;
    run_plant();
    begin
      real f_assisted = final_freq_error(0, 200);
      real f_pll = final_freq_error(1, 200);
      real rms = rms_phase_deg(0, 1600, 1998);
      $display("false_lock: FLL-assisted PLL ends %0.3f Hz off with rms phase %0.2f deg, PLL alone %0.3f Hz off",
               f_assisted, rms, f_pll);
      check(f_assisted < 1.0, $sformatf("FLL assist left the loop %0.3f Hz off", f_assisted));
      check(rms < 15.0, $sformatf("FLL-assisted loop not phase locked at the end (rms %0.2f deg)", rms));
      check(mode_pulses == 2, $sformatf("%0d mode changes, expected one take per channel", mode_pulses));
    end
  endtask

  // FLL pull-in from 1 Hz with unsynchronized E1 and L5 pilot secondary codes
  task automatic test_fll_pullin();
    loop_design_t d[2];
    configure(0, SignalE1);
    configure(1, SignalL5);
    d[0] = test_plans::test_plan("fll_pullin", 0, assist_states, assist_bw);
    d[1] = test_plans::test_plan("fll_pullin", 1, assist_states, assist_bw);
    for (int c = 0; c < 2; c++) begin
      plant[c].set_cn0(pullin_cn0, pullin_noise);
      plant[c].traj = new(0.3, -900.0, 0.0, 0.0);
      write_track_cfg(c, 1, 0, 0, 1, 0);
      load_design(c, d[c], next_generation(c, 1));
      start_channel(c, 2000 + 5 * c, 1.0, 3, (c == 0) ? 7 : 11);
    end
    run_epochs(0, 500);
    run_epochs(1, 2000);
    run_plant();
    for (int c = 0; c < 2; c++) begin
      real bias = mean_freq(c, (c == 0) ? 250 : 1000);
      $display("fll_pullin: %s pilot, unsynchronized secondary: mean df %0.4f Hz, mean |df| %0.4f Hz over the second half",
               (c == 0) ? "E1" : "L5", bias, final_freq_error(c, (c == 0) ? 250 : 1000));
      check(bias < 2.0 && bias > -2.0, $sformatf("%s pull-in ends %0.3f Hz off", (c == 0) ? "E1" : "L5", bias));
    end
  endtask

  // New T loaded at every phase of the bit; no interval may straddle an edge
  task automatic test_t_change();
    int t_values[5] = '{20, 4, 40, 5, 10};
    int phases = 20;
    for (int c = 0; c < phases; c++) begin
      configure(c, SignalGpsCa);
      plant[c].set_cn0(50.0, 1);
      plant[c].bit_offset = 3;
      plant[c].traj = new(0.0, 300.0 + c, 0.0, 0.0);
      write_track_cfg(c, 0, 1, 1, 20, (20 - 3) % 20);
      load_design(c, test_plans::test_plan("t_change", 0, assist_states, assist_bw), next_generation(c, 1));
      start_channel(c, 4000 + 3 * c, 0.0, 0, 0);
      run_epochs(c, 60 + c);
    end
    run_plant();
    foreach (t_values[k]) begin
      for (int c = 0; c < phases; c++) begin
        settle(c);
        load_design(c, test_plans::test_plan("t_change", k + 1, assist_states, assist_bw), int'(generation[c]));
        run_epochs(c, 100 + 7 * c + 3 * k);
      end
      run_plant();
    end
    // T = 8 neither divides nor is a multiple of the bit
    settle(0);
    load_design(0, test_plans::test_plan("t_change", 6, assist_states, assist_bw), int'(generation[0]));
    run_epochs(0, 60);
    run_plant();
    check(model[0].drop_t >= 1, "T = 8 set was not dropped by the model");
    $display("t_change: %0d intervals checked against bit edges, %0d straddled", intervals_checked, straddles);
    check(intervals_checked > 100, "too few long intervals checked");
  endtask

  // Restart timed against an update in flight, one pipeline cycle at a time
  task automatic test_restart();
    loop_design_t d = test_plans::test_plan("restart", 0, assist_states, assist_bw);
    longint start_index = 1000;
    configure(0, SignalGpsCa);
    configure(1, SignalGpsCa);
    for (int c = 0; c < 2; c++) begin
      plant[c].set_cn0(50.0, 1);
      plant[c].traj = new(0.0, 700.0, 0.0, 0.0);
      write_track_cfg(c, 0, 1, 0, 20, 0);
      load_design(c, d, next_generation(c, 1));
      start_channel(c, start_index, 2.0, 0, 0);
      run_epochs(c, 6);
    end
    run_plant();
    for (int delay = 0; delay <= 90; delay++) begin
      epoch_dump_t old_dump;
      settle(0);
      run_epochs(1, 3);
      run_epochs(0, 1);
      fork
        run_plant();
        begin
          wait (sent_epochs[0] == target_epochs[0]);
          repeat (delay) @(posedge clk);
          start_index = longint'(plant[0].next_first) + 48000 * 2;
          start_channel(0, start_index, 2.0 + 0.1 * (delay % 5), 0, 0);
          if (trace_chan == 0) $display("trace: cycle %0d restart with delay %0d, generation %0d", cycle, delay, generation[0]);
          load_design(0, d, int'(generation[0]));
        end
      join
      // One dump of the old generation must be dropped with a pulse
      if (delay % 10 == 0) begin
        int pulses_before = stale_pulses;
        longint taken;
        old_dump = '0;
        old_dump.chan = 0;
        old_dump.gen = generation[0] - 4'd1;
        old_dump.index = sample_index_t'(plant[0].next_first);
        scheduler_paused = 1;
        repeat (2) @(posedge clk);
        offer_dump(old_dump, taken);
        scheduler_paused = 0;
        repeat (20) @(posedge clk);
        check(stale_pulses == pulses_before + 1, "stale dump gave no pulse");
      end
      run_epochs(0, 4);
      run_plant();
    end
    $display("restart: 91 restarts against an update in flight, %0d stale pulses", stale_pulses);
  endtask

  // All channels close an interval on the same epoch
  task automatic test_throughput(int channels, int epochs, int command_gap);
    loop_design_t d = test_plans::test_plan("throughput", 0, assist_states, assist_bw);
    for (int c = 0; c < channels; c++) begin
      configure(c, (c % 3 == 2) ? SignalL5 : SignalGpsCa);
      plant[c].set_cn0(45.0, 1);
      plant[c].traj = new(0.1 * c, -2000.0 + 60.0 * c, 0.0, 0.0);
      write_track_cfg(c, 0, 1, 0, 20, 0);
      load_design(c, d, next_generation(c, 1));
    end
    for (int c = 0; c < channels; c++) begin
      start_channel(c, 10000, 1.0, 0, 0);
      repeat (command_gap) @(posedge clk);
    end
    burst_first_cycle = 0;
    for (int c = 0; c < channels; c++) run_epochs(c, epochs);
    run_plant();
    $display("throughput: %0d channels x %0d epochs, %0d updates, worst latency %0d cycles (channel %0d)",
             channels, epochs, updates_seen, worst_latency, worst_latency_chan);
    $display("throughput: %0d dumps in %0d cycles, %0.2f cycles per dump",
             channels * epochs, burst_last_cycle - burst_first_cycle,
             real'(burst_last_cycle - burst_first_cycle) / real'(channels * epochs - 1));
    // The first dump after a start is the partial one, which gives no update
    check(updates_seen == channels * (epochs - 1),
          $sformatf("%0d updates for %0d intervals", updates_seen, channels * (epochs - 1)));
  endtask

  // GPS C/A re-entry at T = 40 ms with 25 Hz error after bit sync
  task automatic test_reentry();
    loop_design_t d = test_plans::test_plan("reentry", 0, assist_states, assist_bw);
    configure(0, SignalGpsCa);
    plant[0].set_cn0(45.0, 1);
    plant[0].bit_offset = 7;
    plant[0].traj = new(0.0, -1500.0, 0.0, 0.0);
    write_track_cfg(0, 0, 1, 1, 20, 13);
    start_channel(0, 6000, 25.0, 0, 0);
    load_design(0, d, int'(generation[0]));
    run_epochs(0, 4000);
    mode_pulses = 0;
    run_plant();
    begin
      real ferr = final_freq_error(0, 400);
      $display("reentry: T = 40 ms, 25 Hz initial error: final |df| %0.3f Hz, worst phase over 400 epochs %0.2f deg",
               ferr, max_abs_phase_deg(0, 3598, 3998));
      check(ferr < 1.0, $sformatf("T = 40 ms loop ends %0.3f Hz off", ferr));
      check(model[0].takes == 1, "T = 40 set was not taken");
    end
  endtask

  // The L5 data component in host operation, its 10-chip secondary code wiped
  // per epoch, bit sync at T = 1 and then T = 20 with per-bit wipe-off. The
  // batches of 97 epochs end inside an interval, so the first dump of the next
  // batch is offered a few cycles after the last one and must wait for the
  // loop engine.
  task automatic test_l5_data_host();
    int c = 5;
    real freq_error;
    int mismatches_before = update_mismatches;
    configure(c, SignalL5);
    plant[c].set_cn0(45.0, 1);
    plant[c].traj = new(0.0, 700.0, 0.0, 0.0);
    write_track_cfg(c, 0, 1, 1, 10, 0);
    load_design(c, test_plans::test_plan("l5_data_host", 0, assist_states, assist_bw),
                next_generation(c, 1));
    start_channel(c, 10000, 2.0, 0, 0);
    run_epochs(c, 300);
    run_plant();
    settle(c);
    load_design(c, test_plans::test_plan("l5_data_host", 1, assist_states, assist_bw),
                int'(generation[c]));
    held_offers = 0;
    for (int k = 0; k < 20; k++) begin
      run_epochs(c, 97);
      run_plant();
    end
    freq_error = final_freq_error(c, 200);
    $display("l5_data_host: %0d held offers, %0d intervals checked, %0d straddled, final |df| %0.3f Hz",
             held_offers, intervals_checked, straddles, freq_error);
    check(held_offers >= 10, $sformatf("only %0d dumps offered while the previous one was in flight",
                                       held_offers));
    check(update_mismatches == mismatches_before, "updates differ from the model");
    check(model[c].takes == 2, $sformatf("%0d gain sets taken, expected 2", model[c].takes));
    check(int'(lock_status[c][15:8]) == 20, $sformatf("active T %0d, expected 20", lock_status[c][15:8]));
    check(intervals_checked > 90 && straddles == 0,
          $sformatf("%0d intervals checked against bit edges, %0d straddled", intervals_checked,
                    straddles));
    check(freq_error < 2.0, $sformatf("T = 20 ms loop ends %0.3f Hz off", freq_error));
  endtask

  // Dumps lost before tracking, at every position of the interval
  task automatic test_lost_epochs();
    for (int c = 0; c < 10; c++) begin
      configure(c, SignalGpsCa);
      plant[c].set_cn0(50.0, 1);
      plant[c].bit_offset = 5;
      plant[c].traj = new(0.0, 400.0 + 20.0 * c, 0.0, 0.0);
      write_track_cfg(c, 0, 1, 1, 20, 15);
      load_design(c, test_plans::test_plan("loop_forms", 2, assist_states, assist_bw),
                  next_generation(c, 1));
      start_channel(c, 7000 + 13 * c, 0.5, 0, 0);
      run_epochs(c, 300);
    end
    run_plant();
    for (int c = 0; c < 10; c++) begin
      settle(c);
      load_design(c, test_plans::test_plan((c < 5) ? "t_change" : "false_lock", (c < 5) ? 2 : 0,
                                           assist_states, assist_bw), int'(generation[c]));
      // One loss early in an interval, one at its last epoch, and two in a row
      drop_epoch[c][400 + 3 * c] = 1;
      drop_epoch[c][460 + 4 * c - 1] = 1;
      drop_epoch[c][550 + c] = 1;
      drop_epoch[c][551 + c] = 1;
      run_epochs(c, 500);
    end
    run_plant();
    for (int c = 0; c < 10; c++) begin
      real rms_before = rms_phase_deg(c, 340, 395);
      real after = rms_phase_deg(c, phase_trace[c].size() - 100, phase_trace[c].size() - 1);
      $display("lost_epochs: channel %0d T = %0d: rms phase %0.2f deg before the losses, %0.2f deg at the end",
               c, (c < 5) ? 4 : 20, rms_before, after);
      check(after < 15.0, $sformatf("channel %0d not phase locked after the losses (rms %0.2f deg)", c, after));
    end
    $display("lost_epochs: %0d dumps lost, %0d intervals checked against bit edges, %0d straddled",
             dropped_dumps, intervals_checked, straddles);
    check(dropped_dumps == 40, $sformatf("%0d dumps lost, expected 40", dropped_dumps));
  endtask

  // Register block: status, events, counters and the access rules
  task automatic test_registers();
    logic [31:0] value;
    bit error;
    int takes_model, drops_model;
    loop_design_t d = test_plans::test_plan("restart", 0, assist_states, assist_bw);
    gain_set_t late_set;

    // Channel 0 takes its set at the start; 1, 2 and 3 have theirs dropped by generation,
    // mode and T
    for (int c = 0; c < 4; c++) begin
      configure(c, SignalGpsCa);
      plant[c].set_cn0(50.0, 1);
      plant[c].traj = new(0.0, 100.0 * c, 0.0, 0.0);
      write_track_cfg(c, 0, 1, 1, 20, 0);
    end
    load_design(0, d, next_generation(0, 1));
    load_design(1, d, next_generation(1, 2));
    load_design(2, d, next_generation(2, 1));
    write_track_cfg(2, 0, 0, 1, 20, 0);
    late_set = trk_gain_design::design_gains(test_plans::test_plan("false_lock", 0, assist_states,
                                                                   assist_bw));
    load_gains(3, late_set, next_generation(3, 1));

    for (int c = 0; c < 4; c++) begin
      reg_read(chan_addr(c, TrackStatusOffset), value);
      check(value[16] == 1'b1, $sformatf("channel %0d TRACK_STATUS shows no pending set", c));
      start_channel(c, 2000, 1.0, 0, 0);
      run_epochs(c, 30);
    end
    run_plant();

    takes_model = 0;
    drops_model = 0;
    for (int c = 0; c < 4; c++) begin
      reg_read(chan_addr(c, GainEventsOffset), value);
      check(value[3:0] == 4'(model[c].events),
            $sformatf("channel %0d GAIN_EVENTS 0x%0x, model 0x%0x", c, value[3:0], model[c].events));
      reg_read(chan_addr(c, TrackStatusOffset), value);
      check(value == model[c].status_word(),
            $sformatf("channel %0d TRACK_STATUS 0x%08x, model 0x%08x", c, value, model[c].status_word()));
      reg_read(chan_addr(c, LockStatusOffset), value);
      check((value & LoopStatusBits) == model[c].lock_word() && value == lock_status[c],
            $sformatf("channel %0d LOCK_STATUS 0x%04x, port 0x%04x, model 0x%04x", c, value[15:0],
                      lock_status[c], model[c].lock_word()));
      takes_model += model[c].takes;
      drops_model += model[c].drops;
    end
    reg_read(GainTakeAddr, value);
    check(int'(value) == takes_model, $sformatf("GAIN_TAKE_COUNT %0d, model %0d", value, takes_model));
    reg_read(GainDropAddr, value);
    check(int'(value) == drops_model, $sformatf("GAIN_DROP_COUNT %0d, model %0d", value, drops_model));

    // Clearing
    reg_write(chan_addr(1, GainEventsOffset), 32'hF);
    reg_read(chan_addr(1, GainEventsOffset), value);
    check(value == 0, $sformatf("GAIN_EVENTS not cleared (0x%0x)", value));
    model[1].events = 0;
    reg_write(GainTakeAddr, 32'd5);
    reg_read(GainTakeAddr, value);
    check(value == 0, $sformatf("GAIN_TAKE_COUNT not cleared (%0d)", value));
    reg_write(GainDropAddr, 32'd0);
    reg_read(GainDropAddr, value);
    check(value == 0, $sformatf("GAIN_DROP_COUNT not cleared (%0d)", value));

    // Staging registers read back
    reg_read(GainGcAddr, value);
    check(value == gain_word(late_set.gc), $sformatf("GAIN_PLL_PHASE reads 0x%08x", value));
    reg_read(GainCfgAddr, value);
    check(value == gain_cfg_word(late_set), $sformatf("GAIN_CFG reads 0x%08x", value));

    // Access rules
    reg_access(1'b1, chan_addr(0, TrackStatusOffset), 32'h1, value, error);
    check(error, "write to TRACK_STATUS did not answer SLVERR");
    reg_access(1'b1, chan_addr(0, LockStatusOffset), 32'h1, value, error);
    check(error, "write to LOCK_STATUS did not answer SLVERR");
    reg_access(1'b0, chan_addr(0, 20'h14), 32'h0, value, error);
    check(error, "read of channel offset 0x14 did not answer SLVERR");
    reg_access(1'b1, chan_addr(0, 20'hFC), 32'h0, value, error);
    check(error, "write to channel offset 0xFC did not answer SLVERR");
    reg_access(1'b0, RegionTrackGlobal + 20'h028, 32'h0, value, error);
    check(error, "read of global offset 0x028 did not answer SLVERR");
    reg_access(1'b0, chan_addr(0, GainLoadOffset), 32'h0, value, error);
    check(!error && value == 0, $sformatf("GAIN_LOAD read gave 0x%08x, error %0d", value, error));

    // A dump for a channel that was never started is dropped with a pulse
    begin
      epoch_dump_t stray = '0;
      int pulses_before = stale_pulses;
      longint taken;
      stray.chan = 6'd40;
      scheduler_paused = 1;
      repeat (2) @(posedge clk);
      offer_dump(stray, taken);
      scheduler_paused = 0;
      repeat (100) @(posedge clk);
      check(stale_pulses == pulses_before + 1, "dump for an idle channel gave no stale pulse");
    end

    // Stop, then the status shows the channel idle and no update follows
    stop_channel(0);
    repeat (10) @(posedge clk);
    reg_read(chan_addr(0, TrackStatusOffset), value);
    check(value[24] == 1'b0 && value[23:20] == generation[0],
          $sformatf("TRACK_STATUS after stop 0x%08x", value));
    check(lock_status[0][0] == 1'b0, "lock status still shows the loop after a stop");
    check(model[1].drop_gen == 1 && model[2].drop_mode == 1 && model[3].drop_t == 1,
          "the register test did not reach each drop reason");
    $display("registers: %0d takes and %0d drops seen in the counters", takes_model, drops_model);
  endtask

  // Random mix on a fixed seed: signal styles, gain loads that are taken or dropped,
  // restarts, stops and lost dumps on 16 channels at once
  task automatic test_random_mix();
    trk_random rng = new(64'd424242);
    loop_design_t designs[9];
    int restarts = 0;
    int loads = 0;
    int takes = 0;
    int drops = 0;
    designs[0] = test_plans::test_plan("loop_forms", 2, assist_states, assist_bw);
    designs[1] = test_plans::test_plan("loop_forms", 5, assist_states, assist_bw);
    designs[2] = test_plans::test_plan("loop_forms", 4, assist_states, assist_bw);
    for (int k = 3; k < 9; k++)
      designs[k] = test_plans::test_plan("t_change", k - 1, assist_states, assist_bw);

    for (int c = 0; c < 16; c++) begin
      bit l5 = rng.coin();
      bit synced = rng.coin();
      configure(c, l5 ? SignalL5 : SignalGpsCa);
      plant[c].set_cn0(45.0 + 10.0 * rng.uniform(), 1);
      plant[c].bit_offset = int'(rng.next() % 20);
      plant[c].traj = new(rng.uniform(), 4000.0 * (rng.uniform() - 0.5), 40.0 * (rng.uniform() - 0.5), 0.0);
      if (l5 && rng.coin()) begin
        write_track_cfg(c, 1, 1, 0, 1, 0);
      end else begin
        int period = plant[c].epochs_per_bit;
        write_track_cfg(c, 0, 1, synced, period, (period - plant[c].bit_offset % period) % period);
      end
      load_design(c, designs[0], next_generation(c, 1));
      start_channel(c, 5000 + 101 * c, 2.0 * (rng.uniform() - 0.5), 0, 0);
      run_epochs(c, 80);
    end
    run_plant();

    for (int round = 0; round < 6; round++) begin
      for (int c = 0; c < 16; c++) begin
        real pick = rng.uniform();
        settle(c);
        if (pick < 0.15) begin
          start_channel(c, longint'(plant[c].next_first) + 96000, 2.0 * (rng.uniform() - 0.5), 0, 0);
          restarts++;
        end else if (pick < 0.2) begin
          stop_channel(c);
          repeat (int'(rng.next() % 50)) @(posedge clk);
          start_channel(c, longint'(plant[c].next_first) + 48000, 0.0, 0, 0);
          restarts++;
        end
        // One load in ten names a wrong generation
        load_design(c, designs[int'(rng.next() % 9)],
                    (rng.uniform() < 0.1) ? next_generation(c, 3) : int'(generation[c]));
        loads++;
        if (rng.uniform() < 0.3)
          drop_epoch[c][plant[c].next_epoch + 20 + int'(rng.next() % 60)] = 1;
        run_epochs(c, 60 + int'(rng.next() % 120));
      end
      run_plant();
    end

    for (int c = 0; c < 16; c++) begin
      takes += model[c].takes;
      drops += model[c].drops;
    end
    $display("random_mix: %0d loads, %0d takes, %0d drops, %0d restarts, %0d dumps lost, %0d updates",
             loads, takes, drops, restarts, dropped_dumps, updates_seen);
    check(takes > 20 && drops > 10 && restarts > 5, "random mix did not reach its cases");
  endtask

  // Aiding switched on and off under a tracking loop, each at the first sample of an epoch.
  // The loop engine must rebase its frequency and rate state on the dump that shows the change.
  task automatic test_aiding();
    loop_design_t d = test_plans::test_plan("loop_forms", 2, assist_states, assist_bw);
    real windows[3];
    aid_terms_t terms;
    configure(0, SignalGpsCa);
    plant[0].set_cn0(50.0, 1);
    plant[0].traj = new(0.0, 320.0, 30.0, 0.0);
    terms.on = 1'b1;
    terms.freq = AidFreqW'(longint'(300.0 / SampleRate * Two48));
    terms.rate = AidRateW'(longint'(30.0 / (SampleRate * SampleRate) * Two58));
    write_track_cfg(0, 0, 1, 0, 20, 0);
    load_design(0, d, next_generation(0, 1));
    start_channel(0, 3000, 1.0, 0, 0);
    run_epochs(0, 201);
    run_plant();
    plant[0].schedule_aid(plant[0].next_first, terms, '0);
    run_epochs(0, 200);
    run_plant();
    terms = '0;
    plant[0].schedule_aid(plant[0].next_first, terms, '0);
    run_epochs(0, 200);
    run_plant();
    windows[0] = rms_phase_deg(0, 150, 199);
    windows[1] = rms_phase_deg(0, 200, 399);
    windows[2] = rms_phase_deg(0, 400, 599);
    $display("aiding: rms phase %0.2f deg before, %0.2f deg with aiding, %0.2f deg after; %0d updates dropped at the bank",
             windows[0], windows[1], windows[2], plant[0].stale_updates);
    foreach (windows[k]) check(windows[k] < 15.0, $sformatf("aiding window %0d rms phase %0.2f deg", k, windows[k]));
    check(plant[0].stale_updates == 2, $sformatf("%0d updates dropped by aiding state, expected 2",
                                                 plant[0].stale_updates));
  endtask

  // Runs a started floating-point channel for a number of dumps, in zero time
  function automatic void run_float(int c, int dumps);
    for (int k = 0; k < dumps; k++) begin
      epoch_dump_t next_dump = float_plant[c].make_dump();
      real freq, rate, code;
      if (next_dump.partial) continue;
      float_phase[c].push_back(float_plant[c].last_phase_error);
      if (float_loop[c].take_epoch(float_plant[c].tap_value, longint'(next_dump.index),
                                   float_plant[c].is_bit_edge(float_plant[c].next_epoch), freq,
                                   rate, code))
        float_plant[c].take_real_update(longint'(next_dump.index) + UpdateDelay, freq, rate, code);
    end
  endfunction

  // Sums of the phase error in degrees, taken modulo half a cycle, from an epoch on
  function automatic void phase_moments(int c, bit float_side, int first, output real sum,
                                        output real sum_sq, output int n);
    int size = float_side ? float_phase[c].size() : phase_trace[c].size();
    sum = 0.0;
    sum_sq = 0.0;
    n = 0;
    for (int k = first; k < size; k++) begin
      real v = 360.0 * wrap_half(float_side ? float_phase[c][k] : phase_trace[c][k]);
      sum += v;
      sum_sq += v * v;
      n++;
    end
  endfunction

  // 1-sigma phase jitter of a 3-state PLL at 30 dB-Hz, the RTL loop against the
  // floating-point loop on the same noise
  // The jitter test can run on a set that the gain unit made, with the model's real gains
  bit jitter_from_unit = 0;
  gain_set_t jitter_set;
  gain_values_t jitter_values;

  task automatic test_jitter();
    localparam int Channels = 16;
    localparam int SettleEpochs = 1000;
    loop_design_t d = test_plans::test_plan("jitter_30dbhz", 0, assist_states, assist_bw);
    real spread[2] = '{0.0, 0.0};
    real diff_sum = 0.0, diff_sq = 0.0, track_sq = 0.0;
    real jitter[2], diff, scatter;
    int samples = 0;
    if (!$test$plusargs("WATCHDOG=")) watchdog_cycles = 100 * longint'(jitter_epochs) + 100000;

    for (int c = 0; c < Channels; c++) begin
      int offset = (7 * c) % 20;
      real phase0 = 0.05 * c;
      real doppler = -2400.0 + 310.0 * c;
      real ramp = 0.4 * real'(c % 4) - 0.6;
      configure(c, SignalGpsCa);
      plant[c].set_cn0(30.0, 1);
      plant[c].bit_offset = offset;
      plant[c].traj = new(phase0, doppler, ramp, 0.0);
      write_track_cfg(c, 0, 1, 1, 20, (20 - offset) % 20);
      start_channel(c, 6000 + 53 * c, 0.5, 0, 0);
      if (jitter_from_unit) load_gains(c, jitter_set, int'(generation[c]));
      else load_design(c, d, int'(generation[c]));
      run_epochs(c, jitter_epochs);

      float_plant[c] = new(c, PlantSeed);
      float_plant[c].set_kind(SignalGpsCa);
      float_plant[c].set_cn0(30.0, 1);
      float_plant[c].bit_offset = offset;
      float_plant[c].traj = new(phase0, doppler, ramp, 0.0);
      float_plant[c].start(start_cmd[c], 0, 0);
      float_loop[c] = new();
      float_loop[c].start(start_cmd[c]);
      float_loop[c].load(d);
      if (jitter_from_unit) float_loop[c].gains = jitter_values;
      float_phase[c].delete();
      run_float(c, jitter_epochs);
    end
    run_plant();

    // Jitter about each channel's mean, pooled over the channels
    for (int c = 0; c < Channels; c++) begin
      real channel_jitter[2];
      for (int side = 0; side < 2; side++) begin
        real sum, sum_sq;
        int n;
        phase_moments(c, side, SettleEpochs, sum, sum_sq, n);
        spread[side] += sum_sq - sum * sum / real'(n);
        channel_jitter[side] = $sqrt((sum_sq - sum * sum / real'(n)) / real'(n));
        if (side == 0) samples += n;
      end
      for (int k = SettleEpochs; k < phase_trace[c].size(); k++)
        track_sq += (360.0 * wrap_half(phase_trace[c][k] - float_phase[c][k])) ** 2;
      diff_sum += channel_jitter[0] - channel_jitter[1];
      diff_sq += (channel_jitter[0] - channel_jitter[1]) ** 2;
      $display("jitter_30dbhz: channel %0d: RTL %0.4f deg, floating point %0.4f deg", c,
               channel_jitter[0], channel_jitter[1]);
      check(model[c].takes == 1 && float_loop[c].active,
            $sformatf("channel %0d did not take its T = 20 set", c));
      check(phase_trace[c].size() == float_phase[c].size()
            && plant[c].rng.state == float_plant[c].rng.state,
            $sformatf("channel %0d: the floating-point loop saw other epochs or noise than the RTL", c));
    end
    for (int side = 0; side < 2; side++) jitter[side] = $sqrt(spread[side] / real'(samples));
    diff = jitter[0] - jitter[1];
    scatter = $sqrt((diff_sq - diff_sum * diff_sum / Channels) / (Channels - 1));
    $display("jitter_30dbhz: %0d samples at 1 ms on %0d channels after %0d ms of settling", samples,
             Channels, SettleEpochs);
    $display("jitter_30dbhz: the per-channel difference scatters by %0.4f deg (standard error %0.4f deg), the two phase errors differ by %0.4f deg rms",
             scatter, scatter / $sqrt(Channels), $sqrt(track_sq / real'(samples)));
    $display("jitter_30dbhz: 3-state PLL, T = 20 ms, BN = 10 Hz, 30 dB-Hz: 1-sigma jitter RTL %0.4f deg, floating point %0.4f deg, difference %0.4f deg (limit 0.5 deg)",
             jitter[0], jitter[1], diff);
    check(jitter[0] < 15.0 && jitter[1] < 15.0,
          $sformatf("loops not phase locked (RTL %0.2f deg, floating point %0.2f deg)", jitter[0], jitter[1]));
    check(diff <= 0.5 && diff >= -0.5,
          $sformatf("RTL jitter %0.4f deg is %0.4f deg from the floating-point loop", jitter[0], diff));
  endtask

  // Gain sets of every test, written out and checked for noise bandwidth
  // Gain unit on, with coefficient row 0 (no jerk, low-quality oscillator)
  // giving the interval word and a 15 Hz PLL and 5 Hz FLL whatever the C/N0.
  // The PLL has three states and the FLL two in pull-in and fallback.
  task automatic enable_gain_unit(logic [31:0] interval_word);
    reg_write(RegionGain + 20'h000, 32'h0000_2231);
    reg_write(RegionGain + 20'h100, interval_word);
    reg_write(RegionGain + 20'h104, 32'h0);
    reg_write(RegionGain + 20'h110, 32'h00F4_F000);
    reg_write(RegionGain + 20'h114, 32'h0);
    reg_write(RegionGain + 20'h118, 32'h00F3_A000);
    reg_write(RegionGain + 20'h11C, 32'h0);
  endtask

  // Runs a free-running channel in steps of 100 epochs
  task automatic run_free(int c, int steps);
    for (int k = 0; k < steps; k++) begin
      run_epochs(c, 100);
      run_plant();
      if (trace_adaptive)
        $display("%s: epoch %0d lock status 0x%08x error %0.3f Hz corrections %0d", test_name,
                 100 * (k + 1), lock_status[c], freq_trace[c][freq_trace[c].size() - 1],
                 free_corrections);
    end
  endtask

  function automatic real recent_error(int c);
    real sum = 0.0;
    for (int k = freq_trace[c].size() - 100; k < freq_trace[c].size(); k++) sum += freq_trace[c][k];
    return sum / 100.0;
  endfunction

  // A GPS C/A channel in adaptive operation: the gain unit's pull-in and
  // start-up sets, the lock unit's C/N0, bit sync and mode machine, all
  // judged by the plant's truth
  task automatic test_adaptive();
    localparam logic [RegAddrW-1:0] LockStateAddr = RegionLockChannel + 20'h004;
    int c = 0;
    int phase_expected, mode, cn0_quarters;
    real freq_error;
    logic [31:0] value;
    free_run[c] = 1;
    configure(c, SignalGpsCa);
    plant[c].bit_offset = 7;
    plant[c].set_cn0(45.0, 1);
    plant[c].traj = new(0.0, 1500.0, 0.0, 0.0);
    // A zero interval coefficient gives one epoch
    enable_gain_unit(32'h0);
    reg_write(chan_addr(c, TrackCfgOffset), {11'd0, 5'd20, 3'd0, 1'b1, 12'd0});
    start_channel(c, 10000, 3.0, 0, 0);
    lockstep_start(c, SignalGpsCa, 0);
    run_free(c, 30);
    freq_error = recent_error(c);
    reg_read(chan_addr(c, GainEventsOffset), value);
    check(value[0], $sformatf("no gain-unit set taken, GAIN_EVENTS 0x%0x", value));
    reg_read(chan_addr(c, LockStatusOffset), value);
    check(value == lock_status[c], "LOCK_STATUS read and port differ");
    mode = int'(value[18:16]);
    cn0_quarters = int'(value[31:24]);
    check(value[0], "loop not enabled in adaptive operation");
    check(mode == 2 || mode == 3, $sformatf("mode machine in state %0d", mode));
    check(value[3], "no bit sync from the lock unit");
    check(cn0_quarters >= 42 * 4 && cn0_quarters <= 48 * 4,
          $sformatf("C/N0 %0.2f dB-Hz for 45 dB-Hz", real'(cn0_quarters) / 4.0));
    phase_expected = (20 - plant[c].bit_offset % 20) % 20;
    reg_read(LockStateAddr + RegAddrW'(c * 256), value);
    check(int'(value[28:24]) == phase_expected,
          $sformatf("bit phase %0d, plant %0d", value[28:24], phase_expected));
    check(free_updates[c] > 1000, $sformatf("%0d updates", free_updates[c]));
    check(freq_error < 2.0 && freq_error > -2.0,
          $sformatf("mean frequency error %0.3f Hz over the last 100 epochs", freq_error));
    check(free_corrections == 0, "secondary correction on a channel without a secondary code");
    $display("adaptive: mode %0d, C/N0 %0.2f dB-Hz, bit phase %0d, %0d updates, mean error %0.3f Hz",
             mode, real'(cn0_quarters) / 4.0, value[28:24], free_updates[c], freq_error);
    lockstep_report();
  endtask

  // An L5 pilot in adaptive operation: the lock unit's secondary-code search
  // slips the bank's index through the NCO updates until it declares sync,
  // after which the gain unit's 20 ms interval is taken
  task automatic test_adaptive_pilot();
    localparam logic [RegAddrW-1:0] LockStateAddr = RegionLockChannel + 20'h004;
    int c = 3;
    logic [31:0] value;
    real freq_error;
    watchdog_cycles = 4000000;
    free_run[c] = 1;
    configure(c, SignalL5);
    plant[c].set_cn0(45.0, 1);
    plant[c].traj = new(0.0, -900.0, 0.0, 0.0);
    // An interval coefficient of 0.02 s
    enable_gain_unit(32'h00EB_A3D7);
    reg_write(chan_addr(c, TrackCfgOffset), {11'd0, 5'd10, 3'd0, 1'b1, 11'd0, 1'b1});
    start_channel(c, 10000, 2.0, 0, 7);
    lockstep_start(c, SignalL5, 1);
    run_free(c, 40);
    freq_error = recent_error(c);
    reg_read(LockStateAddr + RegAddrW'(c * 256), value);
    check(value[19], $sformatf("no secondary sync from the lock unit, LOCK_STATE 0x%08x", value));
    check(free_corrections > 0, "no secondary correction reached an update");
    check(plant[c].pilot_sync, "the plant never saw a correction");
    value = lock_status[c];
    check(value[4] && value[7], $sformatf("pilot not synchronized in the lock status 0x%08x", value));
    check(int'(value[15:8]) == 20, $sformatf("active T %0d, expected 20", value[15:8]));
    check(freq_error < 2.0 && freq_error > -2.0,
          $sformatf("mean frequency error %0.3f Hz over the last 100 epochs", freq_error));
    $display("adaptive_pilot: lock status 0x%08x, %0d corrections, %0d updates, mean error %0.3f Hz",
             value, free_corrections, free_updates[c], freq_error);
    lockstep_report();
  endtask

  // The L5 data component in adaptive operation: the secondary search runs on
  // the data channel's 10-chip code, its corrections ride in data_corr, and
  // bit sync follows the secondary sync, after which a 20 ms interval is taken
  task automatic test_adaptive_data();
    localparam logic [RegAddrW-1:0] LockStateAddr = RegionLockChannel + 20'h004;
    int c = 5;
    logic [31:0] value;
    real freq_error;
    watchdog_cycles = 4000000;
    free_run[c] = 1;
    configure(c, SignalL5);
    // The symbols start with the secondary code, three epochs into the plant's count
    plant[c].bit_offset = 3;
    plant[c].set_cn0(45.0, 1);
    plant[c].traj = new(0.0, 700.0, 0.0, 0.0);
    // An interval coefficient of 0.02 s
    enable_gain_unit(32'h00EB_A3D7);
    reg_write(chan_addr(c, TrackCfgOffset), {11'd0, 5'd10, 3'd0, 1'b1, 12'd0});
    start_channel(c, 10000, 2.0, 3, 0);
    lockstep_start(c, SignalL5, 0);
    run_free(c, 40);
    freq_error = recent_error(c);
    reg_read(LockStateAddr + RegAddrW'(c * 256), value);
    check(value[19] && value[18], $sformatf("no secondary and bit sync, LOCK_STATE 0x%08x", value));
    check(free_corrections > 0, "no secondary correction reached an update");
    check(plant[c].data_sync, "the plant never saw a data correction");
    value = lock_status[c];
    check(value[3] && !value[7], $sformatf("data bit sync not in use, lock status 0x%08x", value));
    check(int'(value[15:8]) == 20, $sformatf("active T %0d, expected 20", value[15:8]));
    check(freq_error < 2.0 && freq_error > -2.0,
          $sformatf("mean frequency error %0.3f Hz over the last 100 epochs", freq_error));
    $display("adaptive_data: lock status 0x%08x, %0d corrections, %0d updates, mean error %0.3f Hz",
             value, free_corrections, free_updates[c], freq_error);
    lockstep_report();
  endtask

  task automatic test_bandwidth();
    string tests[$] = '{"loop_forms", "jerk_1ms", "jerk_20ms", "false_lock",
                        "fll_pullin", "t_change", "restart", "throughput", "reentry", "lost_epochs",
                        "jitter_30dbhz", "l5_data_host", "aid_toggle_515", "aid_rate_only",
                        "aid_toggle_t20", "aid_open_loop"};
    int rc;
    int fd;
    if (gain_file == "") gain_file = "tracking_gain_sets.txt";
    fd = $fopen(gain_file, "w");
    $fclose(fd);
    foreach (tests[n]) begin
      test_name = tests[n];
      for (int k = 0; k < test_plans::test_plan_count(tests[n]); k++) begin
        loop_design_t plan = test_plans::test_plan(tests[n], k, assist_states, assist_bw);
        log_gain_set(k, trk_gain_design::design_gains(plan), plan);
      end
    end
    test_name = "bandwidth";
    rc = $system($sformatf("python3 dv/tracking/check_bandwidth.py %s > %s.out 2>&1", gain_file,
                           gain_file));
    check(rc == 0, $sformatf("noise bandwidth check exited %0d", rc));

    // Every loop line of the script counts, and its summary line must be there
    begin
      string line;
      bit summary = 0;
      int loops = 0;
      fd = $fopen({gain_file, ".out"}, "r");
      check(fd != 0, "bandwidth check wrote no output");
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
    end
  endtask

  `include "tb_tracking_adaptive.svh"
  `include "tb_tracking_gain_limit.svh"
  `include "tb_tracking_aiding.svh"
  `include "tb_tracking_sync_view.svh"
  `include "tb_tracking_scenarios.svh"
  `include "tb_tracking_false_lock.svh"

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    trace_adaptive = $test$plusargs("TRACE_ADAPTIVE");
    model_loop = $test$plusargs("MODEL_LOOP");
    void'($value$plusargs("GAINFILE=%s", gain_file));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    void'($value$plusargs("TRACE=%d", trace_chan));
    void'($value$plusargs("CN0=%f", forms_cn0));
    void'($value$plusargs("ASSIST_STATES=%d", assist_states));
    void'($value$plusargs("ASSIST_BW=%f", assist_bw));
    void'($value$plusargs("FORMS_EPOCHS=%d", forms_epochs));
    void'($value$plusargs("PULLIN_CN0=%f", pullin_cn0));
    void'($value$plusargs("PULLIN_NOISE=%d", pullin_noise));
    void'($value$plusargs("FALSE_LOCK_CN0=%f", false_lock_cn0));
    void'($value$plusargs("JITTER_EPOCHS=%d", jitter_epochs));
    for (int c = 0; c < channel_count; c++) begin
      plant[c] = new(c, PlantSeed);
      model[c] = new(c);
      generation[c] = '0;
      cmd_cycle[c] = 0;
      last_dump_cycle[c] = 0;
      sent_epochs[c] = 0;
      target_epochs[c] = 0;
      last_update_epoch[c] = -1;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "loop_forms": fork test_loop_forms(); join
      "jerk_1ms": fork test_jerk(1, 1, "jerk_1ms"); join
      "jerk_20ms": fork test_jerk(20, 0, "jerk_20ms"); join
      "false_lock": fork test_false_lock(); join
      "fll_pullin": fork test_fll_pullin(); join
      "t_change": fork test_t_change(); join
      "restart": fork test_restart(); join
      "throughput": fork test_throughput(64, 40, 8); join
      "command_burst": fork test_throughput(64, 4, 0); join
      "reentry": fork test_reentry(); join
      "l5_data_host": fork test_l5_data_host(); join
      "lost_epochs": fork test_lost_epochs(); join
      "registers": fork test_registers(); join
      "random_mix": fork test_random_mix(); join
      "aiding": fork test_aiding(); join
      "aid_toggle_515": fork test_aid_toggle_515(); join
      "aid_rate_only": fork test_aid_rate_only(); join
      "aid_toggle_t20": fork test_aid_toggle_t20(); join
      "aid_open_loop": fork test_aid_open_loop(); join
      "aid_boost": fork test_aid_boost(); join
      "bandwidth": fork test_bandwidth(); join
      "jitter_30dbhz": fork test_jitter(); join
      "adaptive": fork test_adaptive(); join
      "adaptive_pilot": fork test_adaptive_pilot(); join
      "adaptive_data": fork test_adaptive_data(); join
      "sync_view": fork test_sync_view(); join
      "gain_limit_normal": fork test_gain_limit_normal(); join
      default: begin
        bit known;
        run_adaptive_test(test_name, known);
        if (!known) run_scenario_test(test_name, known);
        if (!known) run_false_lock_step_test(test_name, known);
        check(known, $sformatf("unknown test %s", test_name));
      end
    endcase

    repeat (20) @(posedge clk);
    for (int c = 0; c < channel_count; c++)
      check(plant[c].late_updates == 0, $sformatf("channel %0d: %0d updates applied late", c, plant[c].late_updates));
    check(adaptive_run || gain_limit_pulses == 0, $sformatf("gain_limit_o high in %0d cycles without a gain unit", gain_limit_pulses));
    $display("tracking %s: %0d updates checked, %0d mismatched, worst latency %0d cycles, %0d cycles",
             test_name, updates_seen, update_mismatches, worst_latency, cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
