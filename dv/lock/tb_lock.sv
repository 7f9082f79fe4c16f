// Unit tests of the lock and quality unit against a correlation-domain signal
// model: C/N0 accuracy per signal kind, bit and secondary sync, the detectors,
// the mode machine and the registers.
`timescale 1ns / 1ps

module tb_lock;

  import lgn_pkg::*;
  import lgn_track_pkg::*;

  localparam int N = 64;
  localparam real Pi = 3.14159265358979;
  localparam real NoiseSigma = 600.0;

  // Signal kinds
  typedef enum int {
    KindGps,
    KindE1Data,
    KindE1Pilot,
    KindL5Pilot,
    KindL5Data
  } kind_e;

  // Correlation-domain model of one channel
  typedef struct {
    bit active;
    kind_e kind;
    int gen;
    int e;
    int pb;
    int sec_len;
    bit pilot;
    int code[25];
    int true_offset;
    int bank_offset;
    int slip_pending;
    int slip_epoch;
    real cn0;
    real phase;
    real freq;
    real phase_step;
    bit other_on;
    bit one;
    bit other_taps;
    bit other_dark;
    real other_phase;
    int bit_phase;
    int symbol;
    int epoch;
    int skip_at;
    int skip_len;
    int lose_slips;
    int keep_every;
    int declare_epoch;
    int stray_phase;
    int settle;
    bit force_pll;
    bit force_fll;
    bit plain;
    real plain_level;
    real plain_other;
    int plain_step;
  } chan_model_t;

  logic clk, rst_n;
  logic epoch_valid, itv_valid, cmd_valid, sync_ready;
  epoch_obs_t epoch_obs;
  interval_obs_t itv_obs;
  chan_cmd_t cmd;
  logic [N-1:0] adaptive;
  logic sync_valid, mode_valid, gain_valid, lock_event, mode_change;
  sync_event_t sync_ev;
  mode_event_t mode_ev;
  logic step_valid;
  freq_step_t step;
  gain_status_t gain_status;
  logic hold_valid;
  hold_result_t hold;
  lock_flags_t [N-1:0] flags;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;

  lgn_lock #(
      .NumChannels(N)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .epoch_valid_i      (epoch_valid),
      .epoch_obs_i        (epoch_obs),
      .itv_valid_i        (itv_valid),
      .itv_obs_i          (itv_obs),
      .cmd_valid_i        (cmd_valid),
      .cmd_i              (cmd),
      .adaptive_i         (adaptive),
      .sync_valid_o       (sync_valid),
      .sync_o             (sync_ev),
      .sync_ready_i       (sync_ready),
      .mode_valid_o       (mode_valid),
      .mode_o             (mode_ev),
      .step_valid_o       (step_valid),
      .step_o             (step),
      .gain_status_valid_o(gain_valid),
      .gain_status_o      (gain_status),
      .hold_valid_i       (hold_valid),
      .hold_i             (hold),
      .lock_flags_o       (flags),
      .reg_req_i          (reg_req),
      .reg_rsp_o          (reg_rsp),
      .lock_event_o       (lock_event),
      .mode_change_o      (mode_change)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("CHECK FAILED: %s", what);
    end
  endtask

  // Gaussian noise
  function automatic real uniform();
    return (real'($urandom) + 1.0) / 4294967297.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * Pi * uniform());
  endfunction

  function automatic int clamp24(real v);
    if (v > 8388607.0) return 8388607;
    if (v < -8388608.0) return -8388608;
    return $rtoi(v);
  endfunction

  // Secondary codes: L5 pilot NH20, L5 data NH10, E1-C CS25
  localparam string CodeNh20 = "00000100110101001110";
  localparam string CodeNh10 = "0000110101";
  localparam string CodeCs25 = "0011100000001010110110010";

  chan_model_t model[N];

  // Events seen
  sync_event_t sync_seen[$];
  mode_event_t mode_seen[$];
  gain_status_t status_seen[$];
  int lock_pulses = 0;
  int mode_pulses = 0;
  bit queue_high = 1'b0;

  always @(posedge clk) if (rst_n && dut.sync_count > 4) queue_high <= 1'b1;

  int mode_epoch[$];
  int sync_epoch[$];
  freq_step_t step_seen[$];
  longint step_cycle[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (sync_valid && sync_ready) begin
        sync_seen.push_back(sync_ev);
        sync_epoch.push_back(model[sync_ev.chan].epoch);
      end
      if (mode_valid) begin
        mode_seen.push_back(mode_ev);
        mode_epoch.push_back(model[mode_ev.chan].epoch);
      end
      if (gain_valid) status_seen.push_back(gain_status);
      if (step_valid) begin
        step_seen.push_back(step);
        step_cycle.push_back(cycle);
      end
      if (lock_event) lock_pulses++;
      if (mode_change) mode_pulses++;
    end
  end

  // Slips of the model's bank, applied two epochs after the event unless the
  // model is told to lose them
  always @(posedge clk) begin
    if (rst_n && sync_valid && sync_ready && sync_ev.kind == SyncSecSlip) begin
      if (model[sync_ev.chan].lose_slips > 0) begin
        model[sync_ev.chan].lose_slips--;
      end else begin
        model[sync_ev.chan].slip_pending++;
        model[sync_ev.chan].slip_epoch = model[sync_ev.chan].epoch + 2;
      end
    end
    if (rst_n && sync_valid && sync_ready && sync_ev.kind == SyncSecDeclare)
      model[sync_ev.chan].declare_epoch = model[sync_ev.chan].epoch;
  end

  // Hold results in place of the gain unit: one per gain status of a channel
  // in PullIn, Fallback or Adaptive, at most one every four cycles
  bit hold_auto = 1'b1;
  bit hold_ok[N];
  hold_result_t hold_queue[$];
  int holds_sent = 0;

  initial foreach (hold_ok[c]) hold_ok[c] = 1'b1;

  always @(posedge clk) begin
    if (rst_n && gain_valid && hold_auto && hold_queue.size() < 16 &&
        gain_status.mode inside {ChanModePullIn, ChanModeFallback, ChanModeAdaptive})
      hold_queue.push_back('{chan: gain_status.chan, gen: gain_status.gen, ok: hold_ok[gain_status.chan]});
  end

  initial begin
    hold_valid = 1'b0;
    hold = '0;
    forever begin
      @(posedge clk);
      hold_valid <= 1'b0;
      if (rst_n && hold_queue.size() > 0) begin
        hold <= hold_queue.pop_front();
        hold_valid <= 1'b1;
        holds_sent++;
        @(posedge clk);
        hold_valid <= 1'b0;
        repeat (2) @(posedge clk);
      end
    end
  end

  // Bus helpers
  task automatic reg_access(bit write, int addr, int wdata, output int rdata, output bit err);
    reg_req <= '{valid: 1'b1, write: write, addr: RegAddrW'(addr), wdata: wdata};
    do @(posedge clk); while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    err = reg_rsp.error;
    reg_req <= '0;
    @(posedge clk);
  endtask

  task automatic reg_write(int addr, int wdata);
    int rdata;
    bit err;
    reg_access(1'b1, addr, wdata, rdata, err);
    check(!err, $sformatf("write 0x%05x answered an error", addr));
  endtask

  task automatic reg_read(int addr, output int rdata);
    bit err;
    reg_access(1'b0, addr, 0, rdata, err);
    check(!err, $sformatf("read 0x%05x answered an error", addr));
  endtask

  task automatic command(chan_op_e op, int chan, int gen);
    cmd <= '0;
    cmd.op <= op;
    cmd.chan <= ChanW'(chan);
    cmd.gen <= GenW'(gen);
    cmd_valid <= 1'b1;
    @(posedge clk);
    cmd_valid <= 1'b0;
  endtask

  // Channel set-up
  function automatic void setup(int chan, kind_e kind, real cn0, int gen);
    chan_model_t m;
    string code;
    m = '{kind: KindGps, default: 0};
    m.active = 1'b1;
    m.kind = kind;
    m.gen = gen;
    m.cn0 = cn0;
    m.phase = 2.0 * Pi * uniform();
    m.bit_phase = $urandom_range(0, 19);
    m.symbol = 1;
    m.skip_at = -1;
    m.keep_every = 0;
    m.stray_phase = -1;
    m.settle = 1;
    code = "";
    case (kind)
      KindGps: begin
        m.e = 0;
        m.pb = 20;
      end
      KindE1Data: begin
        m.e = 2;
        m.pb = 1;
        m.other_on = 1'b1;
      end
      KindE1Pilot: begin
        m.e = 2;
        m.pb = 1;
        m.pilot = 1'b1;
        m.other_on = 1'b1;
        code = CodeCs25;
      end
      KindL5Pilot: begin
        m.e = 0;
        m.pb = 1;
        m.pilot = 1'b1;
        m.other_on = 1'b1;
        m.other_phase = Pi / 2.0;
        code = CodeNh20;
      end
      default: begin
        m.e = 0;
        m.pb = 10;
        m.other_on = 1'b1;
        m.other_phase = -Pi / 2.0;
        code = CodeNh10;
      end
    endcase
    m.sec_len = code.len();
    for (int i = 0; i < m.sec_len; i++) m.code[i] = (code[i] == "1") ? 1 : 0;
    model[chan] = m;
  endfunction

  // First half and full prompt of a component with Gaussian noise
  function automatic void noisy_halves(real ci, real cs, output cplx_acc_t half, output cplx_acc_t prompt);
    real h_i, h_q, g_i, g_q, sd;
    sd = NoiseSigma / $sqrt(2.0);
    h_i = ci / 2.0 + sd * gauss();
    h_q = cs / 2.0 + sd * gauss();
    g_i = ci / 2.0 + sd * gauss();
    g_q = cs / 2.0 + sd * gauss();
    half.i = AccW'(clamp24(h_i));
    half.q = AccW'(clamp24(h_q));
    prompt.i = AccW'(clamp24(h_i + g_i));
    prompt.q = AccW'(clamp24(h_q + g_q));
  endfunction

  // Prompt of a plain channel, both parts even
  localparam int PlainNoiseAmp = 4096;
  localparam real PlainNoise = 16777216.0;

  function automatic cplx_acc_t plain_prompt(real level, int e, real phase);
    cplx_acc_t p;
    real amp;
    p = '0;
    if (level <= 0.0) return p;
    amp = $sqrt(PlainNoise * (1.0 + 10.0 ** ((level - 30.0 + 3.0103 * real'(e)) / 10.0)));
    p.i = AccW'(2 * $rtoi(amp * $cos(phase) / 2.0));
    p.q = AccW'(2 * $rtoi(amp * $sin(phase) / 2.0));
    return p;
  endfunction

  // Presence level of a window as specified, from the powers sent
  function automatic real window_level(real power_sum, real noise_sum, int e);
    if (power_sum <= noise_sum) return -1.0e9;
    return 10.0 * $log10((power_sum - noise_sum) / noise_sum) - 10.0 * $log10((2.0 ** real'(e)) * 1.0e-3);
  endfunction

  // One epoch of a channel: signal, noise, data and secondary chip
  function automatic epoch_obs_t make_epoch(int chan, output real phase_out);
    chan_model_t m;
    epoch_obs_t obs;
    real t_epoch, n_var, amp, s, ci, cs;
    int k, true_chip, bank_index, bank_chip;
    m = model[chan];
    k = m.epoch;
    t_epoch = 1.0e-3 * (2.0 ** m.e);
    n_var = 2.0 * NoiseSigma * NoiseSigma;
    amp = $sqrt((10.0 ** (m.cn0 / 10.0)) * t_epoch * n_var);

    // Data symbol and secondary chip
    if (!m.pilot) begin
      if (m.pb <= 1) m.symbol = ($urandom_range(0, 1) == 1) ? 1 : -1;
      else if ((k % m.pb) == (m.bit_phase % m.pb)) m.symbol = ($urandom_range(0, 1) == 1) ? 1 : -1;
      else if (m.stray_phase >= 0 && (k % m.pb) == m.stray_phase && $urandom_range(0, 63) == 0) m.symbol = -m.symbol;
    end
    true_chip = 0;
    bank_index = 0;
    bank_chip = 0;
    if (m.sec_len >= 2) begin
      if (m.slip_pending > 0 && k >= m.slip_epoch) begin
        m.bank_offset += m.slip_pending;
        m.slip_pending = 0;
      end
      true_chip = m.code[(k + m.true_offset) % m.sec_len];
      bank_index = (k + m.bank_offset) % m.sec_len;
      bank_chip = m.code[bank_index];
    end
    s = real'(m.symbol) * ((true_chip == 1) ? -1.0 : 1.0);
    ci = s * amp * $cos(m.phase);
    cs = s * amp * $sin(m.phase);

    obs = '0;
    obs.chan = ChanW'(chan);
    obs.gen = GenW'(m.gen);
    obs.epoch = EpochW'(k);
    obs.pilot = m.pilot;
    noisy_halves(ci, cs, obs.half, obs.prompt);
    // The other component of E1 and L5, at the same power with its own
    // symbols, which the meter sees only through its power. Its taps can
    // also be fed on a channel started with one component, and its signal
    // left out.
    if (m.other_on || m.other_taps) begin
      real sign, other_amp;
      sign = ($urandom_range(0, 1) == 1) ? 1.0 : -1.0;
      other_amp = m.other_dark ? 0.0 : amp;
      noisy_halves(sign * other_amp * $cos(m.phase + m.other_phase), sign * other_amp * $sin(m.phase + m.other_phase),
                   obs.other_half, obs.other_prompt);
    end
    // A plain channel has no noise: the halves differ by exactly 4,096 on I,
    // so the meter's noise estimate is 2^24, and the prompt's power gives the
    // presence level plain_level in dB-Hz (plain_other for the other
    // component). A zero level sends a zero prompt. A nonzero plain_step
    // replaces the 4,096 on the tracked component, and the presence level
    // then no longer follows plain_level.
    if (m.plain) begin
      obs.prompt = plain_prompt(m.plain_level, m.e, m.phase);
      obs.half.i = AccW'((obs.prompt.i + ((m.plain_step != 0) ? m.plain_step : PlainNoiseAmp)) / 2);
      obs.half.q = AccW'(obs.prompt.q / 2);
      if (m.other_on) begin
        obs.other_prompt = plain_prompt(m.plain_other, m.e, m.phase);
        obs.other_half.i = AccW'((obs.other_prompt.i + PlainNoiseAmp) / 2);
        obs.other_half.q = AccW'(obs.other_prompt.q / 2);
      end
    end
    obs.comp.sec_index = SecIndexW'(bank_index);
    obs.comp.sec_chip = bank_chip[0];
    obs.sec_len = PeriodW'(m.sec_len);
    obs.bit_period = BitPeriodW'(m.pb);
    phase_out = m.phase;
    m.phase = m.phase + m.phase_step;
    m.epoch = k + 1;
    model[chan] = m;
    return obs;
  endfunction

  // Interval of one epoch with the prompt and discriminators of the model
  function automatic interval_obs_t make_interval(epoch_obs_t e, real phase, real freq_cycles, int settle);
    interval_obs_t obs;
    real ph;
    obs = '0;
    obs.chan = e.chan;
    obs.gen = e.gen;
    obs.t = IntervalW'(1);
    obs.loop_mode = ((flags[e.chan].mode inside {ChanModePullIn, ChanModeFallback} && !model[e.chan].force_pll) ||
                     model[e.chan].force_fll) ? 2'(ModeFll) : 2'(ModePll);
    obs.prompt.i = SumW'(e.prompt.i);
    obs.prompt.q = SumW'(e.prompt.q);
    ph = $atan2(real'(e.prompt.q), real'(e.prompt.i)) / (2.0 * Pi);
    if (ph > 0.25) ph = ph - 0.5;
    if (ph < -0.25) ph = ph + 0.5;
    obs.phase = DiscrimOutW'($rtoi(ph * 65536.0));
    obs.freq = DiscrimOutW'($rtoi(freq_cycles * 65536.0));
    obs.settle = SettleW'(settle);
    return obs;
  endfunction

  // Sends one epoch (and optionally its interval) every four cycles
  bit fixed_spacing = 1'b0;

  task automatic send(epoch_obs_t e, bit with_itv, interval_obs_t itv);
    epoch_obs <= e;
    epoch_valid <= 1'b1;
    itv_obs <= itv;
    itv_valid <= with_itv;
    @(posedge clk);
    epoch_valid <= 1'b0;
    itv_valid <= 1'b0;
    if (fixed_spacing) repeat (4) @(posedge clk);
    else repeat (3 + $urandom_range(0, 1)) @(posedge clk);
  endtask

  // Runs every active channel for a number of milliseconds
  int now_ms = 0;

  task automatic run_ms(int ms, bit with_itv);
    for (int t = 0; t < ms; t++) begin
      now_ms++;
      for (int c = 0; c < N; c++) begin
        if (model[c].active && ((now_ms % (1 << model[c].e)) == 0)) begin
          epoch_obs_t e;
          real ph;
          e = make_epoch(c, ph);
          if (model[c].skip_at >= 0 && model[c].epoch > model[c].skip_at &&
              model[c].epoch <= model[c].skip_at + model[c].skip_len) continue;
          if (model[c].keep_every > 0 && ((model[c].epoch - 1) % model[c].keep_every) != 0) continue;
          send(e, with_itv, make_interval(e, ph, model[c].freq, model[c].settle));
        end
      end
    end
  endtask

  // LOCK_CFG is written while the channel is stopped, and the start names
  // the components that the channel has
  task automatic start(int chan, int gen, bit adapt);
    adaptive[chan] = adapt;
    model[chan].gen = gen;
    reg_write(32'h30000 + 32'h100 * chan, model[chan].e | (model[chan].one << 4));
    cmd <= '0;
    cmd.op <= CmdStart;
    cmd.chan <= ChanW'(chan);
    cmd.gen <= GenW'(gen);
    cmd.track.data_on <= !model[chan].pilot || model[chan].other_on;
    cmd.track.pilot_on <= model[chan].pilot || model[chan].other_on;
    cmd_valid <= 1'b1;
    @(posedge clk);
    cmd_valid <= 1'b0;
    // The first interval picks its loop mode from the flags of the start
    #0.1;
  endtask

  function automatic real cn0_of(int chan);
    return real'(flags[chan].cn0) / 16.0;
  endfunction

  `include "tb_lock_cn0_tests.svh"

  // Bit sync at 25 dB-Hz at eight phases, with a lost stretch of dumps on half the channels
  task automatic test_bit_sync();
    int done[N];
    for (int c = 0; c < 8; c++) begin
      setup(c, KindGps, 25.0, 3);
      model[c].bit_phase = (c * 7) % 20;
      if (c % 2 == 1) begin
        model[c].skip_at = 300 + 10 * c;
        model[c].skip_len = 20 + 13 * c;
      end
      start(c, 3, 1'b1);
      done[c] = 0;
    end
    for (int s = 0; s < 12; s++) begin
      run_ms(1000, 1'b0);
      while (sync_seen.size() > 0) begin
        sync_event_t ev;
        ev = sync_seen.pop_front();
        check(ev.kind == SyncBit, "only bit sync events on GPS channels");
        check(ev.gen == 3, "event generation");
        check(int'(ev.bit_phase) == model[ev.chan].bit_phase,
              $sformatf("bit phase of channel %0d: %0d, truth %0d", ev.chan, ev.bit_phase, model[ev.chan].bit_phase));
        check(done[ev.chan] == 0, "one declaration per channel");
        done[ev.chan] = s + 1;
      end
    end
    for (int c = 0; c < 8; c++) begin
      $display("bit sync chan %0d phase %0d declared in second %0d", c, model[c].bit_phase, done[c]);
      check(done[c] != 0, $sformatf("bit sync of channel %0d within 12 s", c));
      check(flags[c].bit_sync == (done[c] != 0), "bit sync flag");
    end
  endtask

  // Bit sync across a wrap of the 16-bit epoch field: the channels start
  // 1,000 epochs before the wrap and declare after it, at 40 dB-Hz
  // Rounding of the noise term: a noiseless C/A channel whose half-epoch
  // prompts differ by 22 LSB has |h - g|^2 = 484, which rounds to 0 after the
  // divide by 1,024. With N = 0 and S > 0 the specification reports 1,023.
  task automatic test_cn0_rounding();
    int state;
    setup(0, KindGps, 40.0, 1);
    start(0, 1, 1'b0);
    for (int k = 0; k < 1100; k++) begin
      epoch_obs_t e;
      interval_obs_t itv;
      real ph;
      e = make_epoch(0, ph);
      e.prompt = '{i: 1000, q: 0};
      e.half = '{i: 511, q: 0};
      itv = '0;
      send(e, 1'b0, itv);
    end
    repeat (64) @(posedge clk);
    reg_read(32'h30004, state);
    $display("cn0_rounding: LOCK_STATE %08h", state);
    check(state[10], "C/N0 valid after 1.1 s");
    check(state[9:0] == 10'd1023, $sformatf("C/N0 %0d with a noise term that rounds to zero, expected 1023",
                                             state[9:0]));
  endtask

  task automatic test_epoch_wrap();
    int done[N];
    for (int c = 0; c < 6; c++) begin
      setup(c, KindGps, 40.0, 2);
      model[c].epoch = 65536 - 1000 + 7 * c;
      model[c].bit_phase = (3 * c + 5) % 20;
      start(c, 2, 1'b0);
      done[c] = 0;
    end
    for (int s = 0; s < 6; s++) begin
      run_ms(500, 1'b0);
      while (sync_seen.size() > 0) begin
        sync_event_t ev;
        ev = sync_seen.pop_front();
        check(ev.kind == SyncBit, "bit sync events only");
        check(int'(ev.bit_phase) == model[ev.chan].bit_phase,
              $sformatf("bit phase of channel %0d after the wrap: %0d, truth %0d", ev.chan, ev.bit_phase,
                        model[ev.chan].bit_phase));
        done[ev.chan] = model[ev.chan].epoch;
      end
    end
    for (int c = 0; c < 6; c++) begin
      $display("wrap chan %0d declared at epoch %0d", c, done[c]);
      check(done[c] > 65536, $sformatf("channel %0d declared after the wrap", c));
    end
  endtask

  // Latency: every epoch of an adaptive channel gives one gain status, at
  // most 26 cycles after the observation, whatever the grid phase it meets
  task automatic test_latency();
    longint sent[$];
    int worst, count;
    worst = 0;
    count = 0;
    setup(5, KindGps, 40.0, 3);
    start(5, 3, 1'b1);
    status_seen.delete();
    for (int k = 0; k < 440; k++) begin
      if (k < 400) begin
        epoch_obs_t e;
        real ph;
        e = make_epoch(5, ph);
        epoch_obs <= e;
        epoch_valid <= 1'b1;
        @(posedge clk);
        sent.push_back(cycle);
        epoch_valid <= 1'b0;
      end
      repeat (3 + $urandom_range(0, 5)) begin
        @(posedge clk);
        while (status_seen.size() > 0) begin
          int lat;
          void'(status_seen.pop_front());
          lat = int'(cycle - sent.pop_front());
          if (lat > worst) worst = lat;
          count++;
        end
      end
    end
    $display("latency: %0d statuses, worst %0d cycles", count, worst);
    check(count == 400, $sformatf("one gain status per epoch: %0d", count));
    check(worst <= 26, $sformatf("worst latency %0d cycles", worst));
  endtask

  // Histogram halving: a few stray sign changes at another phase keep the
  // margin below 255, so nothing is declared while the true bin climbs past
  // 255 (about 10,200 epochs at one change in 40) and the bins halve. After
  // 12,000 epochs the margin is lowered to 100, which the halved true bin
  // (about 128 or more) meets at once, whereas a bin that had wrapped
  // instead of halving would hold about 45.
  task automatic test_bit_halving();
    int done, written;
    done = 0;
    reg_write(32'h0601C, 32'hFF01);
    setup(0, KindGps, 45.0, 1);
    model[0].bit_phase = 11;
    model[0].stray_phase = 4;
    start(0, 1, 1'b0);
    run_ms(12000, 1'b0);
    check(sync_seen.size() == 0, "no declaration with a margin out of reach");
    written = model[0].epoch;
    reg_write(32'h0601C, 32'h6401);
    for (int s = 0; s < 10 && done == 0; s++) begin
      run_ms(20, 1'b0);
      while (sync_seen.size() > 0) begin
        sync_event_t ev;
        ev = sync_seen.pop_front();
        check(ev.kind == SyncBit && int'(ev.bit_phase) == 11, $sformatf("bit phase %0d after halving", ev.bit_phase));
        done = model[0].epoch;
      end
    end
    $display("halving: margin lowered at epoch %0d, declared by epoch %0d", written, done);
    check(done != 0 && done - written <= 200, "declared within 200 epochs of the lower margin");
  endtask

  // Secondary sync from every offset of the L5 pilot code
  task automatic test_sec_sync(bit stalled);
    int declared[N];
    for (int c = 0; c < 20; c++) begin
      setup(c, KindL5Pilot, 35.0, 5);
      model[c].true_offset = c;
      model[c].bank_offset = 0;
      start(c, 5, 1'b1);
      declared[c] = 0;
    end
    for (int c = 20; c < 24; c++) begin
      setup(c, KindL5Data, 40.0, 5);
      model[c].true_offset = (3 * (c - 20) + 1) % 10;
      model[c].bank_offset = 0;
      model[c].bit_phase = model[c].true_offset == 0 ? 0 : 10 - model[c].true_offset;
      start(c, 5, 1'b1);
      declared[c] = 0;
    end
    for (int c = 24; c < 29; c++) begin
      setup(c, KindE1Pilot, 35.0, 5);
      model[c].true_offset = 6 * (c - 24);
      model[c].bank_offset = 0;
      start(c, 5, 1'b1);
      declared[c] = 0;
    end
    // Every offset costs one event per chip, so the stalled queue needs longer
    for (int s = 0; s < (stalled ? 40 : 20); s++) begin
      run_ms(100, 1'b0);
      while (sync_seen.size() > 0) begin
        sync_event_t ev;
        ev = sync_seen.pop_front();
        check(ev.gen == 5, "event generation");
        if (ev.kind == SyncSecDeclare) begin
          check(declared[ev.chan] == 0, "one declaration per channel");
          declared[ev.chan] = 100 * (s + 1);
        end
        if (ev.kind == SyncBit) begin
          int truth;
          truth = (10 - model[ev.chan].true_offset % 10) % 10;
          check(ev.chan >= 20, "bit sync only on the L5 data channels");
          check(int'(ev.bit_phase) == truth,
                $sformatf("bit phase of L5 data channel %0d: %0d, truth %0d", ev.chan, ev.bit_phase, truth));
        end
      end
    end
    repeat (20) @(posedge clk);
    for (int c = 0; c < 29; c++) begin
      $display("sec sync chan %0d true offset %0d bank offset %0d declared at %0d ms", c, model[c].true_offset,
               model[c].bank_offset % model[c].sec_len, declared[c]);
      check(declared[c] != 0, $sformatf("secondary sync of channel %0d", c));
      // The scores start once C/N0 is valid (256 ms), then one or two
      // windows of 32 pairs and a slip per epoch of the offset, in steps of
      // 100 ms here
      if (!stalled)
        check(declared[c] <= ((c >= 24) ? 800 : 400),
              $sformatf("channel %0d declared after %0d ms", c, declared[c]));
      check((model[c].bank_offset % model[c].sec_len) == model[c].true_offset,
            $sformatf("bank offset of channel %0d after the search", c));
      check(flags[c].sec_sync, "secondary sync flag");
      if (c >= 20 && c < 24) check(flags[c].bit_sync, "bit sync follows secondary sync on L5 data");
    end
  endtask

  // A lost slip: the search waits 64 pairs for the index jump, then goes on.
  // Offset 1 at 45 dB-Hz with the first slip lost takes three windows and
  // one wait, 3W + 64 counted pairs, after the NS = 256 epochs before C/N0
  // is valid. The model's two-epoch slip delay, the pair at the jump and the
  // few epochs between a decision and its event on the port add less than
  // 12 epochs.
  task automatic test_sec_wait();
    int declares, clears, declare_epoch, clear_epoch;
    fixed_spacing = 1'b1;
    sync_seen.delete();
    sync_epoch.delete();
    setup(0, KindL5Pilot, 45.0, 6);
    model[0].true_offset = 3;
    model[0].bank_offset = 0;
    model[0].lose_slips = 1;
    start(0, 6, 1'b1);
    declares = 0;
    clears = 0;
    for (int t = 0; t < 8; t++) begin
      run_ms(100, 1'b0);
      while (sync_seen.size() > 0) begin
        sync_event_t ev;
        int at;
        ev = sync_seen.pop_front();
        at = sync_epoch.pop_front();
        if (ev.kind == SyncSecDeclare) begin
          declares++;
          if (declares == 1) declare_epoch = at;
        end
        if (ev.kind == SyncClear) begin
          clears++;
          clear_epoch = at;
          check(ev.pilot, "the clear names the pilot");
          check(declares == 1, "the watch clears the first declaration");
        end
      end
    end
    repeat (20) @(posedge clk);
    $display("sec_wait: %0d declarations, %0d clears, bank offset %0d", declares, clears, model[0].bank_offset % 20);
    check(declares == 2 && clears == 1, "a lost slip is cleared by the watch and declared again");
    check(flags[0].sec_sync, "secondary sync after a lost slip");
    check((model[0].bank_offset % 20) == 3, "bank offset after the search");

    // The unit gives up on a bank that did not move with the 63rd epoch
    // counted from the declaring one
    $display("sec_wait: declaration at epoch %0d, clear at epoch %0d", declare_epoch, clear_epoch);
    check(clear_epoch - declare_epoch == 62, $sformatf("clear %0d epochs after the declaration, expected 62",
                                                       clear_epoch - declare_epoch));
  endtask

  // Dumps with a gap of L epochs after each: every index follows the last,
  // but no two epochs are consecutive, so no pair may count and nothing is
  // declared, although C/N0 becomes valid
  task automatic test_sec_gaps();
    int events;
    sync_seen.delete();
    sync_epoch.delete();
    setup(0, KindL5Pilot, 45.0, 5);
    model[0].true_offset = 7;
    model[0].bank_offset = 0;
    model[0].keep_every = 21;
    start(0, 5, 1'b1);
    events = 0;
    for (int t = 0; t < 80; t++) begin
      run_ms(100, 1'b0);
      while (sync_seen.size() > 0) begin
        sync_event_t ev;
        ev = sync_seen.pop_front();
        void'(sync_epoch.pop_front());
        if (ev.kind == SyncSecDeclare || ev.kind == SyncSecSlip) events++;
      end
    end
    repeat (20) @(posedge clk);
    $display("sec_gaps: C/N0 %.2f dB-Hz, %0d search events, sec sync %0b", cn0_of(0), events, flags[0].sec_sync);
    check(cn0_of(0) > 30.0, "C/N0 valid on the gapped dumps");
    check(events == 0, "no pair of epochs that are not consecutive counts");
    check(!flags[0].sec_sync, "no secondary sync without consecutive epochs");
  endtask

  // Secondary sync at 25 dB-Hz: every offset of the L5 pilot code, and
  // offsets of the E1-C and L5 data codes
  task automatic test_sec_sync_weak();
    int declared[N];
    for (int c = 0; c < 20; c++) begin
      setup(c, KindL5Pilot, 25.0, 7);
      model[c].true_offset = c;
      model[c].bank_offset = 0;
    end
    for (int c = 20; c < 25; c++) begin
      setup(c, KindE1Pilot, 25.0, 7);
      model[c].true_offset = 5 * (c - 20) + 2;
      model[c].bank_offset = 0;
    end
    for (int c = 25; c < 30; c++) begin
      setup(c, KindL5Data, 25.0, 7);
      model[c].true_offset = 2 * (c - 25) + 1;
      model[c].bank_offset = 0;
      model[c].bit_phase = 10 - model[c].true_offset;
    end
    for (int c = 0; c < 30; c++) begin
      start(c, 7, 1'b1);
      declared[c] = 0;
    end
    for (int t = 0; t < 10; t++) begin
      run_ms(100, 1'b0);
      while (sync_seen.size() > 0) begin
        sync_event_t ev;
        ev = sync_seen.pop_front();
        check(ev.kind != SyncClear, $sformatf("no clear on channel %0d", ev.chan));
        if (ev.kind == SyncSecDeclare) declared[ev.chan] = 100 * (t + 1);
      end
    end
    repeat (20) @(posedge clk);
    for (int c = 0; c < 30; c++) begin
      $display("weak sec sync chan %0d kind %0d true offset %0d bank offset %0d declared by %0d ms", c,
               model[c].kind, model[c].true_offset, model[c].bank_offset % model[c].sec_len, declared[c]);
      check(declared[c] != 0 && declared[c] <= 800, $sformatf("secondary sync of channel %0d within 0.8 s", c));
      check((model[c].bank_offset % model[c].sec_len) == model[c].true_offset,
            $sformatf("bank offset of channel %0d", c));
    end
  endtask

  // A host correction ends the search without a declaration event, and a
  // channel in host operation declares no offset but 0
  task automatic test_sec_host();
    setup(0, KindL5Pilot, 25.0, 8);
    model[0].true_offset = 7;
    model[0].bank_offset = 0;
    start(0, 8, 1'b0);
    run_ms(10, 1'b0);
    cmd <= '0;
    cmd.op <= CmdSecCorrect;
    cmd.chan <= '0;
    cmd.gen <= GenW'(8);
    cmd.pilot_corr <= '{valid: 1'b1, amount: SecIndexW'(7)};
    cmd_valid <= 1'b1;
    @(posedge clk);
    cmd_valid <= 1'b0;
    model[0].slip_pending = 7;
    model[0].slip_epoch = model[0].epoch + 2;
    run_ms(600, 1'b0);
    repeat (20) @(posedge clk);
    check(flags[0].sec_sync, "secondary sync after the host correction");
    foreach (sync_seen[i]) check(sync_seen[i].kind != SyncSecSlip && sync_seen[i].kind != SyncSecDeclare,
                                 "no search events after the host correction");
    check((model[0].bank_offset % 20) == 7, "bank offset after the host correction");
  endtask

  // The search of a pilot in host operation runs as in adaptive operation:
  // the same offset, one slip per chip of it, one declaration, sec sync and
  // LOCK_EVENTS[5], on an L5 pilot and an E1-C pilot in each operation
  task automatic test_sec_host_declare();
    int slips[4], declares[4], rdata;
    kind_e kinds[4] = '{KindL5Pilot, KindL5Pilot, KindE1Pilot, KindE1Pilot};
    int offsets[4] = '{13, 13, 9, 9};
    sync_seen.delete();
    for (int c = 0; c < 4; c++) begin
      setup(c, kinds[c], 38.0, 2);
      model[c].true_offset = offsets[c];
      model[c].bank_offset = 0;
      start(c, 2, c % 2 == 1);
      slips[c] = 0;
      declares[c] = 0;
    end
    run_ms(2000, 1'b0);
    repeat (40) @(posedge clk);
    foreach (sync_seen[i]) begin
      check(sync_seen[i].gen == 2 && sync_seen[i].pilot, "event of the pilot's generation");
      if (sync_seen[i].kind == SyncSecSlip) slips[sync_seen[i].chan]++;
      if (sync_seen[i].kind == SyncSecDeclare) declares[sync_seen[i].chan]++;
      check(sync_seen[i].kind != SyncClear, "no sync clear");
    end
    for (int c = 0; c < 4; c++) begin
      string operation;
      operation = (c % 2 == 1) ? "adaptive" : "host";
      reg_read(32'h3000C + 32'h100 * c, rdata);
      $display("sec host declare chan %0d %s operation: %0d slips, %0d declarations, bank offset %0d, LOCK_EVENTS 0x%03x",
               c, operation, slips[c], declares[c], model[c].bank_offset % model[c].sec_len, rdata);
      check(slips[c] == offsets[c], $sformatf("%0d slips in %s operation (channel %0d)", slips[c], operation, c));
      check(declares[c] == 1, $sformatf("one declaration in %s operation (channel %0d)", operation, c));
      check((model[c].bank_offset % model[c].sec_len) == offsets[c],
            $sformatf("bank offset in %s operation (channel %0d)", operation, c));
      check(flags[c].sec_sync, $sformatf("sec sync in %s operation (channel %0d)", operation, c));
      check(rdata[5], $sformatf("LOCK_EVENTS[5] in %s operation (channel %0d)", operation, c));
    end
  endtask

  // Steps of C/N0 leave the sums within 2^A ms: 10 dB down and up again on
  // half the channels, and a loss of signal on the other half
  task automatic test_cn0_follow();
    real target[8];
    int settled_at[8];
    for (int c = 0; c < 8; c++) begin
      setup(c, (c % 2 == 0) ? KindGps : KindL5Pilot, 40.0, 10);
      start(c, 10, 1'b0);
    end
    run_ms(2000, 1'b0);
    for (int step = 0; step < 2; step++) begin
      for (int c = 0; c < 8; c++) begin
        if (step == 0) model[c].cn0 = (c < 4) ? 30.0 : 10.0;
        else model[c].cn0 = (c < 4) ? 40.0 : 10.0;
        settled_at[c] = 0;
      end
      for (int t = 1; t <= 15; t++) begin
        run_ms(100, 1'b0);
        for (int c = 0; c < 8; c++) begin
          bit ok;
          ok = (c < 4) ? (cn0_of(c) - model[c].cn0 <= 1.0 && model[c].cn0 - cn0_of(c) <= 1.0)
                       : (cn0_of(c) < 20.0);
          if (ok && settled_at[c] == 0) settled_at[c] = 100 * t;
          if (!ok) settled_at[c] = 0;
        end
      end
      for (int c = 0; c < 8; c++) begin
        if (step == 1 && c >= 4) continue;
        $display("cn0_follow step %0d chan %0d kind %0d to %.0f dB-Hz: %.2f dB-Hz after 1.5 s, settled from %0d ms",
                 step, c, model[c].kind, model[c].cn0, cn0_of(c), settled_at[c]);
        check(settled_at[c] != 0 && settled_at[c] <= 1100,
              $sformatf("channel %0d follows step %0d within 1.1 s (%0d ms)", c, step, settled_at[c]));
      end
    end
  endtask

  // The bit-sync watch: a bit phase that moves is cleared and found again
  task automatic test_bit_watch();
    int bits, clears;
    logic [31:0] state;
    setup(0, KindGps, 35.0, 9);
    model[0].bit_phase = 5;
    start(0, 9, 1'b0);
    run_ms(3000, 1'b0);
    sync_seen.delete();
    reg_read(32'h30004, state);
    check(flags[0].bit_sync && state[28:24] == 5, "bit sync at phase 5");
    model[0].bit_phase = 12;
    bits = 0;
    clears = 0;
    for (int t = 0; t < 100; t++) begin
      run_ms(100, 1'b0);
      while (sync_seen.size() > 0) begin
        sync_event_t ev;
        ev = sync_seen.pop_front();
        if (ev.kind == SyncClear) clears++;
        if (ev.kind == SyncBit && clears > 0) begin
          bits++;
          check(ev.bit_phase == 12, $sformatf("new bit phase %0d", ev.bit_phase));
        end
      end
      if (bits > 0) break;
    end
    $display("bit_watch: %0d clears, %0d declarations after the move", clears, bits);
    check(clears == 1 && bits == 1, "the moved bit phase is cleared and declared again");
    reg_read(32'h30004, state);
    check(flags[0].bit_sync && state[28:24] == 12, "bit sync at phase 12");
  endtask

  // Mode machine: start, pull-in, lock, loss, re-entry, lost; host channels stay idle
  function automatic string mode_name(chan_mode_e m);
    return m.name();
  endfunction

  int mode_cursor = 0;

  // Waits for the next mode event of a channel, which must carry the given state
  task automatic expect_mode(int chan, chan_mode_e mode, int within_ms);
    int t;
    bit seen;
    t = 0;
    seen = 1'b0;
    while (!seen && t <= within_ms) begin
      while (mode_cursor < mode_seen.size() && !seen) begin
        if (mode_seen[mode_cursor].chan == chan) begin
          check(mode_seen[mode_cursor].mode == mode,
                $sformatf("channel %0d enters %s, expected %s", chan, mode_name(mode_seen[mode_cursor].mode),
                          mode_name(mode)));
          seen = 1'b1;
        end
        mode_cursor++;
      end
      if (!seen) begin
        run_ms(1, 1'b1);
        t++;
      end
    end
    check(seen, $sformatf("channel %0d enters %s within %0d ms", chan, mode_name(mode), within_ms));
    $display("mode %s after %0d ms, C/N0 %.2f", mode_name(mode), t, cn0_of(chan));
  endtask

  task automatic test_modes();
    int rdata;
    reg_write(32'h06000, 32'h13F);
    setup(0, KindGps, 40.0, 7);
    model[0].phase = 0.1;
    start(0, 7, 1'b1);
    setup(1, KindGps, 40.0, 2);
    start(1, 2, 1'b0);
    check(flags[0].mode == ChanModePullIn, "adaptive start enters PullIn");
    check(flags[1].mode == ChanModeIdle, "host start stays Idle");

    // Pull-in waits for the settled C/N0 meter and the pull-in time
    expect_mode(0, ChanModePllStart, 400);
    check(flags[0].cn0 >= 10'd320, "PLL entered above the start threshold");
    expect_mode(0, ChanModeAdaptive, 100);
    check(flags[0].phase_lock, "phase lock claimed in Adaptive");
    check(mode_epoch[1] - mode_epoch[0] >= 16, $sformatf("lock claimed afresh in PllStart after %0d intervals",
                                                          mode_epoch[1] - mode_epoch[0]));

    // Loss of phase lock: 100 Hz of residual frequency
    model[0].phase_step = 2.0 * Pi * 0.1;
    expect_mode(0, ChanModeFallback, 200);

    // Re-entry gated on C/N0, then lock again once the loop has pulled the phase in
    model[0].phase_step = 0.0;
    model[0].phase = 0.1;
    expect_mode(0, ChanModeReentry, 200);
    expect_mode(0, ChanModeAdaptive, 200);
    run_ms(100, 1'b1);
    check(flags[0].mode == ChanModeAdaptive && flags[0].phase_lock, "re-entry holds phase lock");

    // Signal gone: Lost after the low time
    // The meter follows the fall within its time constant, so the channel can
    // re-enter and time out again before it is lost
    model[0].cn0 = 10.0;
    begin
      int t;
      t = 0;
      while (flags[0].mode != ChanModeLost && t < 8000) begin
        run_ms(1, 1'b1);
        t++;
      end
      repeat (40) @(posedge clk);
      $display("lost after %0d ms, C/N0 %.2f", t, cn0_of(0));
      check(flags[0].mode == ChanModeLost, "lost within 8 s of the signal loss");
    end
    while (mode_cursor < mode_seen.size()) begin
      check(mode_seen[mode_cursor].mode inside {ChanModeAdaptive, ChanModeFallback, ChanModeReentry, ChanModeLost},
            "only Adaptive, Fallback, Reentry and Lost after the loss");
      mode_cursor++;
    end
    run_ms(20, 1'b1);
    check(flags[0].mode == ChanModeLost, "Lost is final");

    check(mode_seen[$].mode == ChanModeLost, "last mode event is Lost");
    foreach (mode_seen[i]) check(mode_seen[i].chan == 0 && mode_seen[i].gen == 7, "mode events of channel 0 only");
    check(mode_pulses > 0 && lock_pulses > 0, "interrupt pulses");

    // Gain status: adaptive channel only, restart once
    begin
      int restarts;
      restarts = 0;
      foreach (status_seen[i]) begin
        check(status_seen[i].chan == 0, "gain status only for the adaptive channel");
        if (status_seen[i].restart) restarts++;
      end
      check(restarts == 1, "restart set in exactly the first status");
      check(status_seen[0].restart && status_seen[0].mode == ChanModePullIn, "first status is the PullIn restart");
    end

    // Events of channel 0
    reg_read(32'h3000C, rdata);
    check(rdata[0] && rdata[1] && rdata[6] && rdata[7], $sformatf("LOCK_EVENTS 0x%03x", rdata));
    reg_write(32'h3000C, rdata);
    reg_read(32'h3000C, rdata);
    check(rdata == 0, "LOCK_EVENTS cleared by writing ones");

    // A restart clears the state
    command(CmdStart, 0, 8);
    model[0].gen = 8;
    @(posedge clk);
    check(flags[0].mode == ChanModePullIn && !flags[0].phase_lock && flags[0].cn0 == 0, "restart clears the row");
  endtask

  // Spans between the first four mode events (PllStart, Fallback, Reentry,
  // Fallback) in epochs of 4 ms, each within one epoch of its expected value.
  // Fallback counts FLL intervals only, and the intervals still in flight when
  // Fallback is seen carry the PLL, so that span may run up to four epochs
  // long.
  task automatic check_spans(int start_left, int fallback_left, int reentry_left);
    string names[3] = '{"PllStart left", "Fallback re-entered", "Reentry left"};
    int expected[3] = '{start_left, fallback_left, reentry_left};
    check(mode_seen.size() >= 4, "four transitions");
    if (mode_seen.size() < 4) return;
    for (int k = 0; k < 3; k++) begin
      int span = mode_epoch[k + 1] - mode_epoch[k];
      int late = (k == 1) ? 4 : 1;
      $display("%s after %0d epochs", names[k], span);
      check(span >= expected[k] - 1 && span <= expected[k] + late,
            $sformatf("%s after %0d epochs of 4 ms, expected %0d", names[k], span, expected[k]));
    end
  endtask

  // Time in state counted in ms: an E1 channel (4 ms epochs) that never
  // locks leaves PllStart after START_TIMEOUT, 250 intervals of one epoch,
  // re-enters after PULLIN_TIME in Fallback and leaves Reentry again after
  // LOCK_TIMEOUT. The intervals carry no settling time, so the floors rule.
  // The third failed re-entry asks for a sync clear.
  task automatic test_mode_timeout();
    reg_write(32'h06000, 32'h100);
    setup(3, KindE1Pilot, 40.0, 11);
    model[3].bank_offset = model[3].true_offset;
    model[3].phase_step = 2.0 * Pi * 0.1;
    start(3, 11, 1'b1);
    expect_mode(3, ChanModePllStart, 400);
    expect_mode(3, ChanModeFallback, 1100);
    for (int r = 0; r < 3; r++) begin
      int clears;
      clears = 0;
      foreach (sync_seen[i]) clears += (sync_seen[i].kind == SyncClear);
      check(clears == 0, $sformatf("no sync clear before failed re-entry %0d", r + 1));
      expect_mode(3, ChanModeReentry, 100);
      expect_mode(3, ChanModeFallback, 600);
    end
    run_ms(8, 1'b1);
    repeat (40) @(posedge clk);
    begin
      int clears;
      clears = 0;
      foreach (sync_seen[i]) clears += (sync_seen[i].kind == SyncClear && sync_seen[i].chan == 3);
      check(clears == 1, $sformatf("one sync clear after three failed re-entries, %0d seen", clears));
    end
    check(mode_seen.size() >= 8, "eight transitions");
    // PULLIN_TIME of 75 ms is 19 intervals of 4 ms
    check_spans(250, 19, 125);
    check(mode_pulses == 8, $sformatf("mode change pulses: %0d", mode_pulses));
    check(lock_pulses == 0, "lock events disabled");
  endtask

  // Detectors: false lock at 180 degrees per interval and a cycle slip
  task automatic test_detectors();
    int rdata, locktime;
    reg_write(32'h06000, 32'h03F);
    setup(4, KindL5Pilot, 45.0, 9);
    model[4].bank_offset = model[4].true_offset;
    model[4].phase = 0.1;
    start(4, 9, 1'b0);
    run_ms(100, 1'b1);
    check(flags[4].phase_lock, "phase lock at 45 dB-Hz");
    check(!flags[4].false_lock, "no false lock while locked");
    reg_read(32'h30408, locktime);
    check(locktime > 50, $sformatf("lock time counts, %0d epochs", locktime));

    // Half a cycle of phase in three steps: the slip restarts the lock time
    model[4].phase_step = Pi / 3.0;
    run_ms(3, 1'b1);
    model[4].phase_step = 0.0;
    run_ms(2, 1'b1);
    repeat (40) @(posedge clk);
    reg_read(32'h3040C, rdata);
    check(rdata[3], "cycle slip event");
    reg_read(32'h30408, rdata);
    check(rdata < 10, $sformatf("lock time restarted, %0d epochs", rdata));

    // 180 degrees per interval: the PLD alone would keep its claim, but the
    // FLL output reads 90 degrees, and strong false lock ends the claim of a
    // host channel
    model[4].phase_step = Pi;
    model[4].freq = 0.25;
    run_ms(60, 1'b1);
    check(!flags[4].phase_lock, "host channel's claim ended by strong false lock");
    check(flags[4].false_lock, "false lock flagged");
    reg_read(32'h3040C, rdata);
    check(rdata[2], "false lock event");
    check(rdata[1], "phase lock lost event");

    // Corrected: the flag clears as the filter decays, and the claim waits
    // 2^Cf = 32 intervals of 1 ms after the last interval with false lock
    model[4].phase_step = 0.0;
    model[4].freq = 0.0;
    begin
      int clear_ms = -1;
      int claim_ms = -1;
      for (int ms = 1; ms <= 200 && claim_ms < 0; ms++) begin
        run_ms(1, 1'b1);
        repeat (30) @(posedge clk);
        if (clear_ms < 0 && !flags[4].false_lock) clear_ms = ms;
        if (flags[4].phase_lock) claim_ms = ms;
      end
      check(clear_ms > 0 && clear_ms <= 60, $sformatf("false lock cleared with the FLL corrected, at %0d ms", clear_ms));
      check(claim_ms > 0, "phase lock claimed again within 200 ms");
      check(claim_ms < 0 || clear_ms < 0 || claim_ms - clear_ms >= 31,
            $sformatf("claim %0d ms after the false lock cleared, block of 32 intervals", claim_ms - clear_ms));
    end
  endtask

  // Waits scaled from the settling time that the intervals carry. With a
  // settling time of 600 ms and the default factors (1 for the FLL wait, 2
  // for the time-outs) an E1 channel that never locks leaves PllStart after
  // 1,200 ms (300 epochs of 4 ms), waits 600 ms in Fallback (150 epochs) and
  // leaves Reentry after 1,200 ms again. A settling time of 0 leaves the
  // floors, which the mode_timeout test checks.
  task automatic test_mode_settle();
    reg_write(32'h06000, 32'h100);
    setup(3, KindE1Pilot, 40.0, 12);
    model[3].bank_offset = model[3].true_offset;
    model[3].phase_step = 2.0 * Pi * 0.1;
    model[3].settle = 600;
    start(3, 12, 1'b1);
    expect_mode(3, ChanModePllStart, 800);
    expect_mode(3, ChanModeFallback, 1300);
    expect_mode(3, ChanModeReentry, 700);
    expect_mode(3, ChanModeFallback, 1300);
    check_spans(300, 150, 300);
    // PullIn waited the settling time too. The few intervals before the
    // start's LOCK_CFG write count 1 ms each, so the entry can come a few
    // epochs after epoch 150.
    check(mode_epoch[0] >= 149 && mode_epoch[0] <= 154, $sformatf("PllStart entered at epoch %0d", mode_epoch[0]));
  endtask

  // Noise term of the phase-lock detector. A channel at 33 dB-Hz on 1 ms
  // intervals (C/N0 T = 2) in perfect lock reads cos(2 phi) = 1 with the
  // noise taken off, and about 0.6 without it, so thresholds of 0.8 and 0.7
  // claim lock only with the noise term. The noise input is forced to zero
  // first, then left to the meter, and then forced to the model's own value,
  // E|n|^2 = 2 sigma^2 per epoch (720,000 = 22,500 x 2^5). Verilator cannot
  // force an input port, so the test runs in the four-state simulator only.
  task automatic test_pld_noise();
`ifdef VERILATOR
    check(1'b0, "pld_noise needs a force on an input port");
`else
    real meter_noise;
    reg_write(32'h06008, 32'hCCCD);
    reg_write(32'h0600C, 32'hB333);
    setup(6, KindGps, 33.0, 3);
    model[6].phase = 0.0;
    force dut.u_mode.state_i[6].noise = '0;
    start(6, 3, 1'b0);
    force dut.u_mode.state_i[6].noise = '0;
    run_ms(400, 1'b1);
    check(!flags[6].phase_lock, "no lock claimed at 33 dB-Hz without the noise term");
    release dut.u_mode.state_i[6].noise;
    run_ms(400, 1'b1);
    meter_noise = real'(dut.state_q[6].noise.mant) * (2.0 ** real'(dut.state_q[6].noise.expo));
    $display("meter noise %.0f, model 720000", meter_noise);
    check(flags[6].phase_lock, $sformatf("lock claimed at 33 dB-Hz with the meter's noise %.0f", meter_noise));
    force dut.u_mode.state_i[6].noise = '{mant: 16'd22500, expo: 6'd5};
    run_ms(400, 1'b1);
    check(flags[6].phase_lock, "lock claimed at 33 dB-Hz with the model's noise");
    // Unlocked, 100 Hz off: cos(2 phi) averages to zero
    model[6].phase_step = 2.0 * Pi * 0.1;
    run_ms(400, 1'b1);
    check(!flags[6].phase_lock, "no lock 100 Hz off with the noise term");
    // A steady 30 degrees reads cos(2 phi) = 0.5, below 0.7 and above 0.25
    model[6].phase_step = 0.0;
    model[6].phase = Pi / 6.0;
    run_ms(400, 1'b1);
    check(!flags[6].phase_lock, "no lock at a steady 30 degrees against 0.8");
    reg_write(32'h06008, 32'h4000);
    reg_write(32'h0600C, 32'h2666);
    run_ms(400, 1'b1);
    check(flags[6].phase_lock, "lock at a steady 30 degrees against 0.25");
    release dut.u_mode.state_i[6].noise;
`endif
  endtask

  // Registers: reset values, write and read back, errors
  task automatic test_regs();
    int rdata;
    int resets[16] = '{32'h0, 32'h0100_000A, 32'h4CCD, 32'h3333, 32'h1006, 32'h5_1000, 32'h3333, 32'h1030,
                       32'h00C8_0020, 32'h0140_0140, 32'h140, 75, 500, 1000, 0, 75};
    bit err;
    for (int i = 0; i < 16; i++) begin
      reg_read(32'h06000 + 4 * i, rdata);
      check(rdata == resets[i], $sformatf("reset value of 0x%02x: 0x%08x", 4 * i, rdata));
    end
    // All ones into every global register reads back its fields, with the
    // filter shifts clamped
    begin
      int ones[16] = '{32'h13F, 32'h0FFF_000A, 32'hFFFF, 32'hFFFF, 32'hFF08, 32'h8_FFFF, 32'hFFFF, 32'hFFFF,
                       32'h03FF_03FF, 32'h03FF_03FF, 32'h3FF, 32'hFFFF, 32'hFFFF, 32'hFFFF, 32'h3FF, 32'hFFFF};
      for (int i = 0; i < 16; i++) begin
        reg_write(32'h06000 + 4 * i, 32'hFFFF_FFFF);
        reg_read(32'h06000 + 4 * i, rdata);
        check(rdata == ones[i], $sformatf("fields of 0x%02x: 0x%08x, expected 0x%08x", 4 * i, rdata, ones[i]));
        reg_write(32'h06000 + 4 * i, resets[i]);
      end
    end
    reg_write(32'h06010, 32'h1000);
    reg_read(32'h06010, rdata);
    check(rdata == 32'h1001, "a filter shift of 0 stores 1");
    reg_write(32'h06004, 32'h0040_000F);
    reg_read(32'h06004, rdata);
    check(rdata == 32'h0040_000A, $sformatf("leak shift clamps to 10: 0x%08x", rdata));
    reg_write(32'h06020, 32'h0005_0000);
    reg_read(32'h06020, rdata);
    check(rdata == 32'h0005_0001, "window 0 reads as 1");
    // Mode machine, claim margin and presence registers 0x40 to 0x54
    begin
      int mode_resets[6] = '{1000, 32'h0420_1010, 3, 32'h30, 32'h0130_0160, 100};
      int mode_ones[6] = '{32'hFFFF, 32'hFFFF_FFFF, 32'hF, 32'hFF, 32'h03FF_03FF, 32'hFFFF};
      for (int i = 0; i < 6; i++) begin
        reg_read(32'h06040 + 4 * i, rdata);
        check(rdata == mode_resets[i], $sformatf("reset value of 0x%02x: 0x%08x", 64 + 4 * i, rdata));
        reg_write(32'h06040 + 4 * i, 32'hFFFF_FFFF);
        reg_read(32'h06040 + 4 * i, rdata);
        check(rdata == mode_ones[i], $sformatf("fields of 0x%02x: 0x%08x", 64 + 4 * i, rdata));
        reg_write(32'h06040 + 4 * i, mode_resets[i]);
      end
    end
    reg_read(32'h06060, rdata);
    check(rdata == 32'h0020_012C, $sformatf("reset value of SYNC_WATCH: 0x%08x", rdata));
    reg_write(32'h06060, 32'hFFFF_FFFF);
    reg_read(32'h06060, rdata);
    check(rdata == 32'h00FF_0FFF, $sformatf("fields of SYNC_WATCH: 0x%08x", rdata));
    reg_write(32'h06060, 32'h0020_012C);
    reg_access(1'b0, 32'h06080, 0, rdata, err);
    check(err, "unmapped global offset answers an error");
    reg_access(1'b0, 32'h06058, 0, rdata, err);
    check(err, "offset 0x58 answers an error");
    reg_access(1'b1, 32'h0605C, 1, rdata, err);
    check(err, "offset 0x5C answers an error");
    reg_access(1'b1, 32'h33F04, 1, rdata, err);
    check(err, "LOCK_STATE is read only");
    reg_access(1'b0, 32'h33F10, 0, rdata, err);
    check(err, "unmapped channel offset answers an error");
    reg_write(32'h33F00, 32'hFFFF_FFF2);
    reg_read(32'h33F00, rdata);
    check(rdata == 32'h12, "LOCK_CFG");
    reg_read(32'h33F08, rdata);
    check(rdata == 0, "LOCK_TIME of a stopped channel");
    reg_read(32'h33F04, rdata);
    check(rdata == 0, "LOCK_STATE of a stopped channel");
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset();
    int rdata;
    setup(2, KindGps, 35.0, 4);
    start(2, 4, 1'b1);
    fork
      run_ms(300, 1'b1);
      begin
        repeat (2000 + $urandom_range(0, 50)) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        check(!sync_valid && !mode_valid && !gain_valid && !reg_rsp.ready, "no output valid in reset");
        rst_n <= 1'b1;
        @(posedge clk);
        reg_read(32'h06004, rdata);
        check(rdata == 32'h0100_000A, "register access in the first cycle after reset");
      end
    join
    reg_read(32'h30204, rdata);
    check(rdata == 0, "channel state cleared by reset");
    check(flags[2] == '0, "flags cleared by reset");

    // Commands in every cycle, a start and a stop of one channel among them
    cmd <= '0;
    for (int c = 10; c < 20; c++) begin
      cmd.op <= (c == 15) ? CmdStop : CmdStart;
      cmd.chan <= ChanW'((c == 15) ? 14 : c);
      cmd.gen <= GenW'(c % 16);
      cmd_valid <= 1'b1;
      adaptive[c] = (c % 2 == 0);
      @(posedge clk);
    end
    cmd_valid <= 1'b0;
    @(posedge clk);
    for (int c = 10; c < 20; c++) begin
      if (c == 14) check(flags[c].mode == ChanModeIdle, "stopped in the cycle after its start");
      else if (c != 15)
        check(flags[c].mode == ((c % 2 == 0) ? ChanModePullIn : ChanModeIdle),
              $sformatf("start of channel %0d in a run of commands", c));
    end
    reg_read(32'h30E04, rdata);
    check(rdata[31] == 1'b0, "channel 14 not running after the stop");
    reg_read(32'h30D04, rdata);
    check(rdata[31] == 1'b1, "channel 13 running");

    // Observations of an older generation after a restart change nothing
    start(2, 5, 1'b1);
    model[2].gen = 4;
    status_seen.delete();
    run_ms(400, 1'b1);
    repeat (40) @(posedge clk);
    check(flags[2].cn0 == 0 && flags[2].mode == ChanModePullIn && !flags[2].phase_lock,
          "stale observations dropped");
    check(status_seen.size() == 0, "no gain status for stale observations");
    model[2].gen = 5;
    run_ms(400, 1'b1);
    repeat (40) @(posedge clk);
    check(flags[2].cn0 != 0 && status_seen.size() > 0 && status_seen[0].gen == 5 && status_seen[0].restart,
          "current generation taken after the stale ones");
  endtask

  // Stops and restarts of a channel in every cycle around the arrival of an
  // epoch and an interval of its old generation, at each grid phase. After
  // the command the flags read the cleared state, no status or mode event of
  // the old generation leaves later than the next cycle, and a restarted
  // channel counts its settle time from its first new epoch.
  task automatic test_gen_flight();
    int gen, rdata;
    gen = 1;
    reg_write(32'h06004, 32'h0010_000A);
    setup(5, KindGps, 42.0, gen);
    for (int d = -4; d <= 28; d++) begin
      for (int phase = 0; phase < 4; phase++) begin
        for (int restart = 0; restart < 2; restart++) begin
          epoch_obs_t e;
          interval_obs_t itv;
          real ph;
          int old_gen;
          bit stale;
          old_gen = gen;
          start(5, old_gen, 1'b1);
          reg_read(32'h30504, rdata);
          check(rdata[31], $sformatf("channel running after its start (offset %0d)", d));
          run_ms(24, 1'b1);
          check(flags[5].cn0 != 0, $sformatf("C/N0 valid before the command (offset %0d)", d));
          e = make_epoch(5, ph);
          itv = make_interval(e, ph, 0.0, 0);
          gen = (gen + 1) % (2 ** GenW);
          while (dut.grid_q != 2'(phase)) @(posedge clk);
          fork
            begin
              if (d > 0) repeat (d) @(posedge clk);
              command(restart ? CmdStart : CmdStop, 5, gen);
              if (restart) adaptive[5] = 1'b1;
              @(posedge clk);
              #0.1;
              status_seen.delete();
              mode_seen.delete();
            end
            begin
              if (d < 0) repeat (-d) @(posedge clk);
              send(e, 1'b1, itv);
            end
          join
          repeat (40) @(posedge clk);
          stale = 1'b0;
          foreach (status_seen[i]) stale |= (status_seen[i].gen == GenW'(old_gen));
          foreach (mode_seen[i]) stale |= (mode_seen[i].gen == GenW'(old_gen));
          check(!stale, $sformatf("no output of the old generation after the command (offset %0d, grid %0d)", d, phase));
          check(flags[5] == '{mode: restart ? ChanModePullIn : ChanModeIdle, default: '0},
                $sformatf("flags cleared by the command (offset %0d, grid %0d, restart %0d)", d, phase, restart));
          if (restart) begin
            model[5].gen = gen;
            status_seen.delete();
            run_ms(8, 1'b1);
            repeat (40) @(posedge clk);
            check(flags[5].cn0 == 0, $sformatf("settle time counted from the restart (offset %0d)", d));
            check(status_seen.size() > 0 && status_seen[0].restart && status_seen[0].gen == GenW'(gen),
                  $sformatf("first status of the new generation (offset %0d)", d));
            command(CmdStop, 5, gen);
            @(posedge clk);
          end
          gen = (gen + 1) % (2 ** GenW);
          model[5].gen = gen;
        end
      end
    end
    check(dut.u_lock_gen_props.epoch_hits_q >= 200 && dut.u_lock_gen_props.itv_hits_q >= 200,
          $sformatf("commands met observations in flight (%0d epochs, %0d intervals)",
                    dut.u_lock_gen_props.epoch_hits_q, dut.u_lock_gen_props.itv_hits_q));
  endtask

  // A hold result sent by hand while the stand-in is off
  task automatic send_hold(int chan, int gen, bit ok);
    while (hold_valid) @(posedge clk);
    hold <= '{chan: ChanW'(chan), gen: GenW'(gen), ok: ok};
    hold_valid <= 1'b1;
    @(posedge clk);
    hold_valid <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  function automatic int hold_field(int state);
    return (state >> 11) & 3;
  endfunction

  // Hold state gating of each transition. With the stand-in off, PullIn
  // waits for a pass, a fail or a result of another generation does not
  // let it go, and every transition leaves the hold state unknown. A fail
  // ends Adaptive with phase lock still claimed, and Fallback waits for a
  // pass too. A second channel shows that only FLL intervals with a settling
  // time count towards the pull-in wait.
  task automatic test_hold_gate();
    int state;
    hold_auto = 1'b0;
    reg_write(32'h06000, 32'h100);
    setup(8, KindGps, 40.0, 3);
    model[8].phase = 0.1;
    start(8, 3, 1'b1);
    run_ms(400, 1'b1);
    check(flags[8].mode == ChanModePullIn && flags[8].cn0 >= 10'd320, "PullIn waits for a hold result");
    reg_read(32'h30804, state);
    check(hold_field(state) == 0, $sformatf("hold state unknown after the start, LOCK_STATE 0x%08x", state));
    send_hold(8, 3, 1'b0);
    run_ms(20, 1'b1);
    reg_read(32'h30804, state);
    check(flags[8].mode == ChanModePullIn && hold_field(state) == 2, "a failed hold keeps PullIn");
    send_hold(8, 2, 1'b1);
    run_ms(20, 1'b1);
    reg_read(32'h30804, state);
    check(flags[8].mode == ChanModePullIn && hold_field(state) == 2, "a pass of another generation is dropped");
    send_hold(8, 3, 1'b1);
    expect_mode(8, ChanModePllStart, 4);
    reg_read(32'h30804, state);
    check(hold_field(state) == 0, "PllStart starts with the hold state unknown");
    expect_mode(8, ChanModeAdaptive, 200);
    run_ms(50, 1'b1);
    check(flags[8].mode == ChanModeAdaptive && flags[8].phase_lock, "Adaptive holds without a hold result");
    send_hold(8, 3, 1'b0);
    expect_mode(8, ChanModeFallback, 4);
    check(flags[8].phase_lock, "a failed hold ends Adaptive while phase lock is claimed");
    reg_read(32'h30804, state);
    check(hold_field(state) == 0, "Fallback starts with the hold state unknown");
    run_ms(300, 1'b1);
    check(flags[8].mode == ChanModeFallback, "Fallback waits for a hold result");
    send_hold(8, 3, 1'b1);
    expect_mode(8, ChanModeReentry, 4);

    // FLL time: PLL intervals and intervals without a settling time do not count
    setup(9, KindGps, 40.0, 5);
    model[9].settle = 0;
    start(9, 5, 1'b1);
    run_ms(300, 1'b1);
    send_hold(9, 5, 1'b1);
    run_ms(200, 1'b1);
    check(flags[9].mode == ChanModePullIn, "no FLL time without a settling time");
    model[9].settle = 1;
    model[9].force_pll = 1'b1;
    run_ms(200, 1'b1);
    check(flags[9].mode == ChanModePullIn, "no FLL time from PLL intervals");
    model[9].force_pll = 1'b0;
    begin
      int t;
      t = 0;
      while (flags[9].mode == ChanModePullIn && t < 200) begin
        run_ms(1, 1'b1);
        t++;
      end
      // 75 FLL intervals, and up to four epochs until the flags show it
      check(flags[9].mode == ChanModePllStart && t >= 74 && t <= 79,
            $sformatf("PllStart after %0d ms of FLL intervals, expected 75", t));
    end
  endtask

  // False lock on a host channel from its start. The filter of the
  // frequency output is run here as specified, and its flag after each
  // interval is compared with the unit's. A frequency output of a quarter
  // cycle (the 180-degree false lock) sets the flag before NL intervals, so
  // no phase lock is claimed while the prompt reads a perfect lock. With the
  // output back at zero the flag clears and lock is claimed, and a new false
  // lock then leaves the claim in place. FLL intervals clear the flag and a
  // PLL interval sets it again.
  int fl_sum;
  bit fl_expected;
  bit strong_expected;
  int fl_checks = 0;
  int fl_misses = 0;
  int strong_misses = 0;

  task automatic false_lock_step(int chan, int ms, bit force_fll);
    for (int t = 0; t < ms; t++) begin
      epoch_obs_t e;
      interval_obs_t itv;
      real ph;
      int nu;
      model[chan].force_fll = force_fll;
      e = make_epoch(chan, ph);
      itv = make_interval(e, ph, model[chan].freq, model[chan].settle);
      nu = int'(itv.freq);
      fl_sum = fl_sum + nu - (fl_sum >>> 5);
      fl_expected = (itv.loop_mode == 2'(ModePll)) && (((fl_sum >>> 5) > 4096) || ((fl_sum >>> 5) < -4096));

      // Strong false lock: set above twice the threshold, cleared at or below half of it
      if (itv.loop_mode != 2'(ModePll)) strong_expected = 1'b0;
      else if (((fl_sum >>> 5) > 8192) || ((fl_sum >>> 5) < -8192)) strong_expected = 1'b1;
      else if (((fl_sum >>> 5) <= 2048) && ((fl_sum >>> 5) >= -2048)) strong_expected = 1'b0;
      send(e, 1'b1, itv);
      repeat (24) @(posedge clk);
      fl_checks++;
      if (flags[chan].false_lock != fl_expected) fl_misses++;
      if (dut.state_q[chan].fl_strong != strong_expected) strong_misses++;
      now_ms++;
    end
  endtask

  // False-lock detector of one channel by the rule, with the step of an
  // adaptive channel and the intervals in which a new claim is held back
  typedef struct {
    bit adaptive;
    int cf;
    int thr;
    int f;
    bit flag;
    bit strong_flag;
    int hold;
    bit blocked;
    bit step;
    bit down;
    int steps;
  } fl_model_t;

  function automatic void fl_update(ref fl_model_t m, input int nu, input bit pll);
    int level;
    m.f = m.f + nu - (m.f >>> m.cf);
    level = m.f >>> m.cf;
    if (level < 0) level = -level;
    m.step = 1'b0;
    m.blocked = m.hold > 0;
    if (m.hold > 0) m.hold--;
    if (!pll) begin
      m.flag = 1'b0;
      m.strong_flag = 1'b0;
    end else if (m.adaptive && level > (m.thr << 1)) begin
      m.step = 1'b1;
      m.down = m.f < 0;
      m.steps++;
      m.f = 0;
      m.flag = 1'b0;
      m.strong_flag = 1'b0;
      m.blocked = 1'b1;
      m.hold = (1 << m.cf) - 1;
    end else begin
      m.flag = level > m.thr;
      if (level > (m.thr << 1)) m.strong_flag = 1'b1;
      else if (level <= (m.thr >> 1)) m.strong_flag = 1'b0;
    end
  endfunction

  // Intervals at which the false-lock flag or the strong flag changes, for
  // PLL intervals of a constant frequency output from F = 0, by the rule
  function automatic int flag_changes(int on_count, int on_freq, int off_count, bit adaptive, output int steps);
    fl_model_t m;
    int changes = 0;
    m = '{adaptive: adaptive, cf: 5, thr: 4096, default: 0};
    for (int i = 0; i < on_count + off_count; i++) begin
      bit flag = m.flag, strong_flag = m.strong_flag;
      fl_update(m, (i < on_count) ? on_freq : 0, 1'b1);
      if (m.flag != flag || m.strong_flag != strong_flag) changes++;
    end
    steps = m.steps;
    return changes;
  endfunction

  task automatic test_false_lock();
    int rdata;
    reg_write(32'h06000, 32'h03F);
    setup(7, KindL5Pilot, 45.0, 6);
    model[7].bank_offset = model[7].true_offset;
    model[7].phase = 0.1;
    model[7].phase_step = Pi;
    model[7].freq = 0.25;
    fl_sum = 0;
    strong_expected = 1'b0;
    start(7, 6, 1'b0);
    false_lock_step(7, 200, 1'b0);
    check(flags[7].false_lock && !flags[7].phase_lock, "false lock from the start blocks the claim");
    reg_read(32'h3070C, rdata);
    check(rdata[2] && !rdata[0], $sformatf("false lock event without a claim, LOCK_EVENTS 0x%03x", rdata));
    model[7].freq = 0.0;
    model[7].phase_step = 0.0;
    false_lock_step(7, 200, 1'b0);
    check(!flags[7].false_lock && flags[7].phase_lock, "claim once the false lock has cleared");
    model[7].phase_step = Pi;
    model[7].freq = 0.25;
    // From F = 0 the flag sets after 10 intervals and the strong flag after 22
    false_lock_step(7, 15, 1'b0);
    check(flags[7].false_lock && flags[7].phase_lock, "false lock keeps a claim made before it");
    false_lock_step(7, 85, 1'b0);
    check(flags[7].false_lock && !flags[7].phase_lock, "strong false lock ends a host channel's claim");
    false_lock_step(7, 3, 1'b1);
    check(!flags[7].false_lock, "an FLL interval clears false lock");
    false_lock_step(7, 1, 1'b0);
    check(flags[7].false_lock, "the next PLL interval sets it again");
    check(fl_misses == 0, $sformatf("false lock flag after each interval: %0d of %0d differ", fl_misses, fl_checks));
    check(strong_misses == 0, $sformatf("strong false lock after each interval: %0d of %0d differ", strong_misses,
                                        fl_checks));

    // An adaptive channel held in PullIn by a failed hold, with PLL
    // intervals: each change of either false-lock flag sends one more gain
    // status, and each interval that would set strong false lock sends a step
    // instead
    begin
      int first, epochs0, n, n_set, n_clear, flagged, changes, steps, steps_seen;
      hold_ok[14] = 1'b0;
      setup(14, KindL5Pilot, 45.0, 2);
      model[14].bank_offset = model[14].true_offset;
      model[14].phase = 0.1;
      model[14].force_pll = 1'b1;
      start(14, 2, 1'b1);
      run_ms(100, 1'b1);
      repeat (40) @(posedge clk);
      first = status_seen.size();
      epochs0 = model[14].epoch;
      model[14].freq = 0.25;
      model[14].phase_step = Pi;
      run_ms(100, 1'b1);
      model[14].freq = 0.0;
      model[14].phase_step = 0.0;
      run_ms(200, 1'b1);
      repeat (40) @(posedge clk);
      n = statuses_of(14, first, n_set, n_clear);
      flagged = 0;
      for (int i = first; i < status_seen.size(); i++) flagged += (status_seen[i].chan == 14 && status_seen[i].false_lock);
      check(flags[14].mode == ChanModePullIn, "held in PullIn");
      check(flagged > 0 && !flags[14].false_lock, "statuses carry false lock while it is set");
      changes = flag_changes(100, 16384, 200, 1'b1, steps);
      check(n == model[14].epoch - epochs0 + changes,
            $sformatf("%0d statuses for %0d epochs and %0d changes of the false-lock flags", n,
                      model[14].epoch - epochs0, changes));
      steps_seen = 0;
      foreach (step_seen[i]) begin
        if (step_seen[i].chan == 14) begin
          steps_seen++;
          check(step_seen[i].gen == 2 && !step_seen[i].down, $sformatf("step %p", step_seen[i]));
        end
      end
      check(steps_seen == steps, $sformatf("%0d steps of the adaptive channel, %0d by the rule", steps_seen, steps));
      for (int i = first; i < status_seen.size(); i++)
        if (status_seen[i].chan == 14) check(!status_seen[i].fl_strong, "strong false lock in a status of an adaptive channel");
    end
  endtask

  // One epoch and its interval on a channel, checked against the detector by
  // the rule: the flags, the step with its sign and generation within 26
  // cycles, the flags of the channel's last gain status, and no new claim
  // while claims are held. A transition into PllStart or Reentry restarts
  // the detector of the rule.
  fl_model_t flm;

  task automatic fl_checked_interval(int chan);
    epoch_obs_t e;
    interval_obs_t itv;
    real ph;
    int steps0, statuses0, last;
    bit claimed;
    chan_mode_e mode;
    longint sent;
    claimed = flags[chan].phase_lock;
    mode = flags[chan].mode;
    e = make_epoch(chan, ph);
    itv = make_interval(e, ph, model[chan].freq, model[chan].settle);
    fl_update(flm, int'(itv.freq), itv.loop_mode == 2'(ModePll));
    steps0 = step_seen.size();
    statuses0 = status_seen.size();
    sent = cycle;
    send(e, 1'b1, itv);
    repeat (24) @(posedge clk);
    now_ms++;
    if (flags[chan].mode != mode && flags[chan].mode inside {ChanModePllStart, ChanModeReentry}) begin
      flm.f = 0;
      flm.flag = 1'b0;
      flm.strong_flag = 1'b0;
      flm.hold = 0;
      claimed = 1'b0;
    end

    check(step_seen.size() - steps0 == int'(flm.step), $sformatf(
          "channel %0d: %0d steps after an interval, %0d by the rule", chan, step_seen.size() - steps0, flm.step));
    if (flm.step && step_seen.size() > steps0) begin
      check(step_seen[steps0].chan == ChanW'(chan) && step_seen[steps0].gen == GenW'(model[chan].gen) &&
            step_seen[steps0].down == flm.down, $sformatf("step %p, down %0b by the rule", step_seen[steps0], flm.down));
      check(step_cycle[steps0] - sent <= 27, $sformatf("step %0d cycles after its interval", step_cycle[steps0] - sent));
    end
    check(flags[chan].false_lock == flm.flag, $sformatf("channel %0d: false lock %0b, %0b by the rule", chan,
                                                       flags[chan].false_lock, flm.flag));
    check(dut.state_q[chan].fl_strong == flm.strong_flag, $sformatf(
          "channel %0d: strong false lock %0b, %0b by the rule", chan, dut.state_q[chan].fl_strong, flm.strong_flag));
    if (flm.blocked && !claimed) check(!flags[chan].phase_lock, $sformatf("channel %0d: claim while held", chan));
    last = -1;
    for (int i = statuses0; i < status_seen.size(); i++) if (status_seen[i].chan == ChanW'(chan)) last = i;
    if (last >= 0)
      check(status_seen[last].false_lock == flm.flag && status_seen[last].fl_strong == flm.strong_flag, $sformatf(
            "channel %0d: gain status with false lock %0b and strong %0b", chan, status_seen[last].false_lock,
            status_seen[last].fl_strong));
  endtask

  function automatic int steps_of(int chan);
    int n = 0;
    foreach (step_seen[i]) n += (step_seen[i].chan == ChanW'(chan));
    return n;
  endfunction

  // An L5 pilot at 45 dB-Hz started in a 180-degree false lock (a quarter
  // cycle per interval) or off by freq, with the detector's rule from zero
  task automatic fl_start(int chan, int gen, bit adapt, real freq, real phase_step, int cf);
    setup(chan, KindL5Pilot, 45.0, gen);
    model[chan].bank_offset = model[chan].true_offset;
    model[chan].phase = 0.1;
    model[chan].phase_step = phase_step;
    model[chan].freq = freq;
    model[chan].force_pll = adapt;
    hold_ok[chan] = 1'b0;
    flm = '{adaptive: adapt, cf: cf, thr: 4096, default: 0};
    start(chan, gen, adapt);
  endtask

  // A 180-degree false lock on adaptive channels and a host channel. From the
  // start the false-lock flag blocks a claim until the step, and the claim
  // then waits 2^Cf intervals. A claim made before a false lock is kept
  // through its step. A frequency output that crosses twice the threshold at
  // once gives a step (here down) and LOCK_EVENTS[2] without the flag ever
  // being set. A host channel gets no step and keeps the strong flag. A
  // transition into PllStart clears the count, so the PLL claims lock long
  // before 2^Cf intervals have passed.
  task automatic test_false_lock_step();
    int rdata, index, step_at, claim_at, pulses, transition_at;
    reg_write(32'h06000, 32'h004);

    // False lock from the start, then the claim after the hold
    fl_start(20, 3, 1'b1, 0.25, Pi, 5);
    step_at = -1;
    for (index = 0; index < 200 && step_at < 0; index++) begin
      fl_checked_interval(20);
      if (flm.step) step_at = index;
    end
    check(step_at > 0, $sformatf("step after %0d intervals", step_at));
    check(!flags[20].phase_lock, "no claim before the step");
    model[20].phase_step = 0.0;
    model[20].freq = 0.0;
    claim_at = -1;
    for (; index < step_at + 80; index++) begin
      fl_checked_interval(20);
      if (claim_at < 0 && flags[20].phase_lock) claim_at = index;
    end
    $display("false_lock_step: step at interval %0d, claim at interval %0d", step_at, claim_at);
    check(claim_at == step_at + 32, $sformatf("claim %0d intervals after the step, the first outside the hold",
                                              claim_at - step_at));
    check(steps_of(20) == 1, $sformatf("one step, %0d seen", steps_of(20)));

    // A claim made before the false lock is kept through the step and the hold
    reg_write(32'h3140C, 32'h1FF);
    model[20].phase_step = Pi;
    model[20].freq = 0.25;
    step_at = -1;
    for (int i = 0; i < 200 && (step_at < 0 || i < step_at + 40); i++) begin
      fl_checked_interval(20);
      if (flm.step) step_at = i;
      if (step_at >= 0) begin
        model[20].phase_step = 0.0;
        model[20].freq = 0.0;
      end
      check(flags[20].phase_lock, $sformatf("claim kept %0d intervals into the false lock", i));
    end
    check(steps_of(20) == 2, $sformatf("a second step, %0d seen", steps_of(20)));
    reg_read(32'h3140C, rdata);
    check(rdata[2] && !rdata[1], $sformatf("false lock event and no lost claim, LOCK_EVENTS 0x%03x", rdata));
    command(CmdStop, 20, 4);
    model[20].active = 1'b0;

    // Twice the threshold crossed in one interval: a step down and the event
    // without the flag, at Cf = 1
    reg_write(32'h06014, 32'h1_1000);
    fl_start(21, 5, 1'b1, -0.3, 0.0, 1);
    reg_read(32'h3150C, rdata);
    check(rdata == 0, $sformatf("LOCK_EVENTS 0x%03x before the step", rdata));
    pulses = lock_pulses;
    fl_checked_interval(21);
    check(flm.step && flm.down, "the rule sends a step down at the first interval");
    reg_read(32'h3150C, rdata);
    check(rdata[2] && !flags[21].false_lock, $sformatf("step event, LOCK_EVENTS 0x%03x", rdata));
    check(lock_pulses == pulses + 1, $sformatf("%0d lock event pulses for the step", lock_pulses - pulses));
    model[21].freq = 0.0;
    repeat (4) fl_checked_interval(21);
    check(steps_of(21) == 1, $sformatf("one step down, %0d seen", steps_of(21)));
    command(CmdStop, 21, 6);
    model[21].active = 1'b0;
    reg_write(32'h06014, 32'h5_1000);

    // A host channel keeps the flags and gets no step
    fl_start(23, 7, 1'b0, 0.25, Pi, 5);
    repeat (80) fl_checked_interval(23);
    check(flm.strong_flag && flags[23].false_lock && steps_of(23) == 0,
          $sformatf("host channel: strong false lock %0b and %0d steps", dut.state_q[23].fl_strong, steps_of(23)));
    command(CmdStop, 23, 8);
    model[23].active = 1'b0;

    // A transition into PllStart clears the count, at Cf = 8 and 256 intervals
    reg_write(32'h06014, 32'h8_1000);
    fl_start(24, 9, 1'b1, 0.0, 0.0, 8);
    model[24].force_fll = 1'b1;
    repeat (300) fl_checked_interval(24);
    model[24].force_fll = 1'b0;
    model[24].phase_step = Pi;
    model[24].freq = 0.3;
    step_at = -1;
    for (index = 0; index < 400 && step_at < 0; index++) begin
      fl_checked_interval(24);
      if (flm.step) step_at = index;
    end
    check(step_at > 0 && flags[24].mode == ChanModePullIn, $sformatf("step after %0d intervals in PullIn", step_at));
    model[24].phase_step = 0.0;
    model[24].freq = 0.0;
    hold_ok[24] = 1'b1;
    transition_at = -1;
    claim_at = -1;
    for (; index < step_at + 200 && claim_at < 0; index++) begin
      fl_checked_interval(24);
      if (transition_at < 0 && flags[24].mode == ChanModePllStart) transition_at = index;
      if (transition_at >= 0 && flags[24].phase_lock) claim_at = index;
    end
    $display("false_lock_step: step at %0d, PllStart at %0d, claim at %0d", step_at, transition_at, claim_at);
    check(transition_at > step_at && transition_at < step_at + 20, "PllStart soon after the step");
    check(claim_at > 0 && claim_at < step_at + 256, $sformatf("claim %0d intervals after the step", claim_at - step_at));
    reg_write(32'h06014, 32'h5_1000);
  endtask

  // Presence state expected from a steady level, as specified
  real present_level = 22.0;
  real absent_level = 19.0;

  function automatic bit next_absent(bit known, bit absent, real level);
    if (known && !absent) return level < absent_level;
    return !(level >= present_level);
  endfunction

  // Level of the windows of a plain channel in steady state
  function automatic real plain_window_level(int chan);
    cplx_acc_t p, o;
    real power;
    p = plain_prompt(model[chan].plain_level, model[chan].e, model[chan].phase);
    power = real'(p.i) * real'(p.i) + real'(p.q) * real'(p.q);
    if (model[chan].other_on) begin
      o = plain_prompt(model[chan].plain_other, model[chan].e, model[chan].phase);
      power = (power + real'(o.i) * real'(o.i) + real'(o.q) * real'(o.q)) / 2.0;
    end
    return window_level(power, PlainNoise, model[chan].e);
  endfunction

  // Presence levels and hysteresis. A GPS channel steps through levels
  // around both thresholds, and an E1 channel with both components (4 ms
  // epochs, windows of 25 epochs) follows the mean of their powers. Each
  // step runs two full windows and more, every level stays at least 0.15 dB
  // from a threshold, and the state read from LOCK_STATE[29] must follow the
  // rule. A restart leaves the state unknown (read as present) until its
  // first window, which then compares with the present level alone.
  task automatic presence_steps(real gps_levels[], real e1_levels[], ref bit known[2], ref bit absent[2]);
    int chans[2] = '{10, 11};
    for (int k = 0; k < gps_levels.size(); k++) begin
      model[10].plain_level = gps_levels[k];
      model[11].plain_level = e1_levels[k];
      model[11].plain_other = e1_levels[k] - 1.0;
      run_ms(250, 1'b1);
      repeat (40) @(posedge clk);
      foreach (chans[i]) begin
        int c, state;
        real level;
        c = chans[i];
        level = plain_window_level(c);
        check(level < -1.0e6 || ((level - present_level > 0.15 || present_level - level > 0.15) &&
                                 (level - absent_level > 0.15 || absent_level - level > 0.15)),
              $sformatf("step %0d level %.3f dB-Hz clear of the thresholds", k, level));
        absent[i] = next_absent(known[i], absent[i], level);
        known[i] = 1'b1;
        reg_read(32'h30000 + 32'h100 * c + 4, state);
        check(state[29] == absent[i], $sformatf("channel %0d step %0d at %.3f dB-Hz: absent %0d, expected %0d", c, k,
                                                 level, state[29], absent[i]));
      end
    end
  endtask

  task automatic test_presence();
    bit known[2], absent[2];
    int state;
    setup(10, KindGps, 0.0, 3);
    model[10].plain = 1'b1;
    model[10].phase = 0.3;
    setup(11, KindE1Data, 0.0, 4);
    model[11].plain = 1'b1;
    model[11].phase = 1.1;
    model[10].plain_level = 20.5;
    model[11].plain_level = 20.5;
    model[11].plain_other = 19.5;
    start(10, 3, 1'b0);
    start(11, 4, 1'b0);
    reg_read(32'h30A04, state);
    check(!state[29], "unknown presence reads as present");
    known = '{0, 0};
    absent = '{0, 0};
    presence_steps('{20.5, 21.75, 22.3, 19.3, 18.75, 21.0, 23.0, 20.5}, '{21.1, 22.3, 23.0, 19.9, 19.1, 21.7, 23.5, 21.2},
                   known, absent);
    check(!absent[0] && !absent[1], "present at 20.5 dB-Hz after the channels were present");

    // Restart at 20.5 dB-Hz: the first level compares with the present level
    start(10, 5, 1'b0);
    model[10].gen = 5;
    start(11, 6, 1'b0);
    model[11].gen = 6;
    reg_read(32'h30A04, state);
    check(!state[29], "a restart leaves the state unknown");
    known = '{0, 0};
    presence_steps('{20.5, 0.0}, '{21.2, 0.0}, known, absent);
    check(absent[0] && absent[1], "absent after the restart");

    // Other levels and a window of 10 ms
    reg_write(32'h06050, 32'h01E0_0200);
    reg_write(32'h06054, 10);
    present_level = 32.0;
    absent_level = 30.0;
    known = '{0, 0};
    start(10, 7, 1'b0);
    model[10].gen = 7;
    start(11, 8, 1'b0);
    model[11].gen = 8;
    presence_steps('{31.0, 32.5, 30.5, 29.5}, '{32.0, 33.5, 31.0, 29.5}, known, absent);
    check(absent[0] && absent[1], "absent below 30 dB-Hz with the levels moved");

    // Windows of one epoch: the state follows an epoch within 26 cycles, at
    // every grid phase of its arrival
    reg_write(32'h06054, 0);
    for (int phase = 0; phase < 4; phase++) begin
      epoch_obs_t e;
      real ph;
      int waited;
      model[10].plain_level = 40.0;
      run_ms(4, 1'b0);
      repeat (40) @(posedge clk);
      check(!dut.state_q[10].absent, "present at 40 dB-Hz");
      model[10].plain_level = 0.0;
      e = make_epoch(10, ph);
      while (dut.grid_q != 2'(phase)) @(posedge clk);
      epoch_obs <= e;
      epoch_valid <= 1'b1;
      @(posedge clk);
      epoch_valid <= 1'b0;
      waited = 0;
      #0.1;
      while (!dut.state_q[10].absent && waited < 60) begin
        @(posedge clk);
        #0.1;
        waited++;
      end
      $display("presence state after %0d cycles at grid %0d", waited, phase);
      check(waited <= 26, $sformatf("presence state %0d cycles after the epoch at grid %0d", waited, phase));
    end
  endtask

  // Gain statuses of a channel from a point in the list
  function automatic int statuses_of(int chan, int from, output int absent_set, output int absent_clear);
    int n;
    n = 0;
    absent_set = 0;
    absent_clear = 0;
    for (int i = from; i < status_seen.size(); i++) begin
      if (status_seen[i].chan == chan) begin
        n++;
        if (status_seen[i].absent) absent_set++;
        else absent_clear++;
      end
    end
    return n;
  endfunction

  // Presence in the mode machine, with present and absent levels of 30 and
  // 27 dB-Hz so that C/N0 stays above LOST_CN0. An absent channel stays in
  // PullIn with its hold state pass, and its gain statuses carry absent.
  // The interval after a change of presence sends one more status, counted
  // while a failed hold keeps the channel in PullIn. With REENTRY_FAILS
  // at 1, a re-entry that times out while the channel is absent asks for no
  // sync clear, and one that times out while it is present does.
  task automatic test_presence_modes();
    int first, n, n_set, n_clear, epochs0, modes0, clears;
    reg_write(32'h06000, 32'h100);
    reg_write(32'h06050, 32'h01B0_01E0);
    reg_write(32'h06048, 1);
    setup(12, KindGps, 0.0, 9);
    model[12].plain = 1'b1;
    model[12].plain_level = 25.0;
    model[12].phase = 0.0;
    start(12, 9, 1'b1);
    run_ms(600, 1'b1);
    check(flags[12].mode == ChanModePullIn && flags[12].cn0 >= 10'd320, "absent channel stays in PullIn");
    hold_ok[12] = 1'b0;
    begin
      int state;
      reg_read(32'h30C04, state);
      check(hold_field(state) == 1 && state[29], $sformatf("with its hold state pass, LOCK_STATE 0x%08x", state));
    end
    n = statuses_of(12, 0, n_set, n_clear);
    check(status_seen[$].absent, "its gain status carries absent");

    // Present: one more status than epochs in the step
    run_ms(20, 1'b1);
    repeat (40) @(posedge clk);
    first = status_seen.size();
    epochs0 = model[12].epoch;
    modes0 = mode_seen.size();
    model[12].plain_level = 32.0;
    run_ms(300, 1'b1);
    repeat (40) @(posedge clk);
    n = statuses_of(12, first, n_set, n_clear);
    check(flags[12].mode == ChanModePullIn && mode_seen.size() == modes0, "failed hold keeps PullIn");
    check(n == model[12].epoch - epochs0 + 1,
          $sformatf("%0d statuses for %0d epochs and a change of presence", n, model[12].epoch - epochs0));
    check(n_set > 0 && !status_seen[$].absent, "statuses carry the change");
    hold_ok[12] = 1'b1;
    expect_mode(12, ChanModePllStart, 10);
    expect_mode(12, ChanModeAdaptive, 300);

    // Re-entry that times out while absent, then while present
    hold_ok[12] = 1'b0;
    expect_mode(12, ChanModeFallback, 10);
    model[12].phase_step = Pi / 3.0;
    hold_ok[12] = 1'b1;
    expect_mode(12, ChanModeReentry, 200);
    model[12].plain_level = 25.0;
    expect_mode(12, ChanModeFallback, 600);
    check(flags[12].mode == ChanModeFallback, "Fallback after the re-entry timed out");
    begin
      int state;
      reg_read(32'h30C04, state);
      check(state[29], "absent when the re-entry timed out");
    end
    run_ms(10, 1'b1);
    repeat (40) @(posedge clk);
    clears = 0;
    foreach (sync_seen[i]) clears += (sync_seen[i].kind == SyncClear && sync_seen[i].chan == 12);
    check(clears == 0, "no sync clear for a re-entry failed while absent");
    model[12].plain_level = 32.0;
    expect_mode(12, ChanModeReentry, 400);
    expect_mode(12, ChanModeFallback, 600);
    run_ms(10, 1'b1);
    repeat (40) @(posedge clk);
    clears = 0;
    foreach (sync_seen[i]) clears += (sync_seen[i].kind == SyncClear && sync_seen[i].chan == 12);
    check(clears == 1, "a sync clear for a re-entry failed while present");
  endtask

  // Claim margin against the detector run here as specified, with V in
  // real arithmetic. A plain GPS channel (no noise, a steady phase) is
  // started for each case, and after each interval the unit's phase lock
  // must equal the claim predicted here, except where D_on^2 lies within
  // 2^-4 of k^2 V, where either outcome is correct.
  typedef struct {
    longint d_on;
    longint d_off;
    real n;
    int count;
    bit claimed;
  } pld_model_t;

  function automatic int lead_pos(longint value);
    int pos;
    pos = -1;
    for (int i = 0; i < 63; i++) if (value[i]) pos = i;
    return pos;
  endfunction

  // One interval of one epoch: the claim after it, or -1 near the boundary
  function automatic int pld_interval(ref pld_model_t m, input longint i_sum, input longint q_sum, input int mant,
                                      input int expo, input int cn0, input bit cn0_valid, input int k16,
                                      input int t_on, input int t_off, input int shift, input int settle);
    longint big, in_n, qn_n, nn, x, y, a_i, a_q;
    int p, q, s, lead;
    real c, v, a, kk, d2;
    bit margin, boundary, signal;
    a_i = (i_sum < 0) ? -i_sum : i_sum;
    a_q = (q_sum < 0) ? -q_sum : q_sum;
    big = (a_i > a_q) ? a_i : a_q;
    p = (big == 0) ? 0 : lead_pos(big);
    if (mant == 0) q = 0;
    else begin
      lead = lead_pos(longint'(mant));
      q = (lead + expo) / 2 + 1;
      if (q > 31) q = 31;
    end
    s = 14 - ((p > q) ? p : q);
    if (big == 0) begin
      in_n = 0;
      qn_n = 0;
      nn = 0;
    end else begin
      in_n = (s >= 0) ? (i_sum <<< s) : (i_sum >>> -s);
      qn_n = (s >= 0) ? (q_sum <<< s) : (q_sum >>> -s);
      if (expo + 2 * s >= 0) nn = longint'(mant) <<< (expo + 2 * s);
      else nn = longint'(mant) >>> -(expo + 2 * s);
      if (nn > 64'hFFFF_FFFF) nn = 64'hFFFF_FFFF;
    end
    x = in_n * in_n - qn_n * qn_n;
    y = in_n * in_n + qn_n * qn_n - nn;
    m.d_on = m.d_on + x - ((longint'(t_on) * y) >>> 16) - (m.d_on >>> shift);
    m.d_off = m.d_off + x - ((longint'(t_off) * y) >>> 16) - (m.d_off >>> shift);
    m.count++;
    a = 1.0 - 1.0 / real'(1 << shift);
    m.n = a * a * m.n + 1.0;
    c = cn0_valid ? 10.0 ** (real'(cn0) / 160.0) : 0.0;
    v = (real'(nn) * real'(nn) + 4.0 * c * 1.0e-3 * real'(nn) * real'(nn)) *
        (1.0 + (real'(t_on) / 65536.0) ** 2) * m.n;
    kk = (real'(k16) / 16.0) ** 2;
    d2 = real'(m.d_on) * real'(m.d_on);
    margin = (m.d_on > 0) && (d2 > kk * v);
    boundary = (m.d_on > 0) && (d2 > kk * v * (1.0 - 1.0 / 16.0)) && (d2 <= kk * v * (1.0 + 1.0 / 16.0)) && k16 != 0;
    signal = !cn0_valid || cn0 >= 320;
    if (m.claimed) begin
      m.claimed = signal && (m.d_off >= 0);
      return m.claimed;
    end
    if (boundary && signal && m.count >= settle) return -1;
    m.claimed = signal && m.count >= settle && margin;
    return m.claimed;
  endfunction

  int margin_checks = 0;
  bit claim_seen[$];

  // A start runs the false-lock block of 2^Cf = 32 intervals, which is longer
  // than NL = 16, so the first claim can come at interval 32
  localparam int StartBlock = 32;

  // Claim of each interval result of channel 13, in order
  always @(posedge clk) if (rst_n && dut.itv_take && dut.itv_res.chan == 13) claim_seen.push_back(dut.itv_res.phase_lock);

  // From interval fast_from on, the epochs of the case follow each other
  // every four or five cycles, so that an interval reads the effective count
  // as the previous one writes it
  task automatic margin_case(int chan, int gen, real level, real phase_deg, int k16, int intervals, int fast_from,
                             output int claim_at, output int differ, input int cn0_from = 9,
                             input int step = PlainNoiseAmp);
    pld_model_t m;
    int cn0;
    bit cn0_valid;
    int expected_of[$];
    longint noise;
    int noise_mant, noise_expo;
    m = '{d_on: 0, d_off: 0, n: 0.0, count: 0, claimed: 0};
    reg_write(32'h0604C, k16);
    setup(chan, KindGps, 0.0, gen);
    model[chan].plain = 1'b1;
    model[chan].plain_level = level;
    model[chan].plain_step = step;
    model[chan].phase = phase_deg * Pi / 180.0;

    // Noise of the halves' step as a 16-bit mantissa and an exponent
    noise = longint'(step) * longint'(step);
    noise_expo = 0;
    while (noise >= 65536) begin
      noise = noise >> 1;
      noise_expo++;
    end
    noise_mant = int'(noise);

    start(chan, gen, 1'b0);
    claim_seen.delete();
    claim_at = -1;
    differ = 0;
    for (int t = 0; t < intervals; t++) begin
      epoch_obs_t e;
      interval_obs_t itv;
      real ph;
      int expected;
      // The interval reads the meter's state as the previous epoch left it
      cn0 = flags[chan].cn0;
      cn0_valid = (t >= cn0_from);
      e = make_epoch(chan, ph);
      itv = make_interval(e, ph, 0.0, model[chan].settle);
      send(e, 1'b1, itv);
      if (t < fast_from) repeat (24) @(posedge clk);
      expected = pld_interval(m, longint'(itv.prompt.i), longint'(itv.prompt.q), (t == 0) ? 0 : noise_mant,
                              (t == 0) ? 0 : noise_expo, cn0, cn0_valid, k16, 32'h4CCD, 32'h3333, 6,
                              StartBlock);
      expected_of.push_back(expected);
      now_ms++;
    end
    repeat (40) @(posedge clk);
    check(claim_seen.size() == intervals, $sformatf("%0d interval results of %0d", claim_seen.size(), intervals));
    foreach (claim_seen[t]) begin
      margin_checks++;
      if (expected_of[t] >= 0 && claim_seen[t] != expected_of[t][0]) begin
        differ++;
        if (differ <= 5) $display("interval %0d: claim %0d, expected %0d", t + 1, claim_seen[t], expected_of[t]);
      end
      if (claim_seen[t] && claim_at < 0) claim_at = t + 1;
    end
    command(CmdStop, chan, gen);
  endtask

  task automatic test_claim_margin();
    int claim_at, differ;
    real phases[5] = '{25.0, 30.0, 30.0, 5.0, 20.0};
    int margins[5] = '{32'h30, 32'h30, 0, 32'h50, 32'h30};
    real levels[5] = '{30.0, 30.0, 30.0, 30.0, 24.0};
    int claims[5];
    // C/N0 valid after 8 ms, before the first claim can be made
    reg_write(32'h06004, 32'h0008_000A);
    for (int i = 0; i < 5; i++) begin
      margin_case(13, i + 1, levels[i], phases[i], margins[i], 300, (i % 2 == 0) ? 300 : 20, claim_at, differ);
      claims[i] = claim_at;
      $display("margin case %0d: %.1f dB-Hz, %.1f degrees, k %.2f: claimed at interval %0d", i, levels[i], phases[i],
               real'(margins[i]) / 16.0, claim_at);
      check(differ == 0, $sformatf("case %0d: claim after each interval as computed, %0d differ", i, differ));
    end
    check(claims[0] > StartBlock, "a steady 25 degrees claims later than the start block with the margin");
    check(claims[1] < 0, "a steady 30 degrees does not claim with k = 3");
    check(claims[2] == StartBlock, "k = 0 claims at the end of the start block");
    check(claims[3] > StartBlock && claims[4] > StartBlock, "other margins and levels claim after the start block");

    // Margin below one LSB of D_on. A step of 256 between the halves gives a
    // noise of 2^16, and a prompt near 2^22 brings Nn down to 1. With the
    // meter held invalid, c is 0 and k sqrt(V) stays under 0.4, so the claim
    // comes at the end of the start block as with k = 0.
    reg_write(32'h06004, 32'h0FFF_000A);
    margin_case(13, 6, 92.0, 5.0, 1, 40, 40, claim_at, differ, 4096, 256);
    $display("margin case 5: 92.0 dB-Hz, Nn 1, k 1/16: claimed at interval %0d", claim_at);
    check(differ == 0, $sformatf("case 5: claim after each interval as computed, %0d differ", differ));
    check(claim_at == StartBlock, "a margin below one LSB claims at the end of the start block");
    reg_write(32'h06004, 32'h0008_000A);
    check(margin_checks > 0, "intervals checked");
  endtask

  initial begin
    string test;
    rst_n = 1'b0;
    epoch_valid = 1'b0;
    itv_valid = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    epoch_obs = '0;
    itv_obs = '0;
    adaptive = '0;
    sync_ready = 1'b1;
    reg_req = '0;
    if (!$value$plusargs("TEST=%s", test)) test = "regs";
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Backpressure on the sync queue in every test, heavy in one. The
    // sec_wait test counts epochs between events as they leave the queue,
    // so it runs without, and with its epochs evenly spaced.
    fork
      forever begin
        @(posedge clk);
        if (test == "sec_sync_stall") sync_ready <= ($urandom_range(0, 599) == 0);
        else if (test == "sec_wait") sync_ready <= 1'b1;
        else sync_ready <= ($urandom_range(0, 3) != 0);
      end
    join_none

    case (test)
      "bit_sync": test_bit_sync();
      "sec_sync": test_sec_sync(1'b0);
      "sec_sync_stall": begin
        test_sec_sync(1'b1);
        check(queue_high, "the sync queue filled so far that decisions waited");
      end
      "sec_wait": test_sec_wait();
      "sec_gaps": test_sec_gaps();
      "sec_sync_weak": test_sec_sync_weak();
      "sec_host": test_sec_host();
      "sec_host_declare": test_sec_host_declare();
      "bit_watch": test_bit_watch();
      "cn0_follow": test_cn0_follow();
      "epoch_wrap": test_epoch_wrap();
      "cn0_rounding": test_cn0_rounding();
      "bit_halving": test_bit_halving();
      "latency": test_latency();
      "modes": test_modes();
      "detectors": test_detectors();
      "pld_noise": test_pld_noise();
      "mode_settle": test_mode_settle();
      "mode_timeout": test_mode_timeout();
      "regs": test_regs();
      "reset": test_reset();
      "gen_flight": test_gen_flight();
      "hold_gate": test_hold_gate();
      "false_lock": test_false_lock();
      "false_lock_step": test_false_lock_step();
      "presence": test_presence();
      "presence_modes": test_presence_modes();
      "claim_margin": test_claim_margin();
      default: begin
        bit known;
        run_cn0_test(test, known);
        if (!known) check(1'b0, {"unknown test ", test});
      end
    endcase

    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (60_000_000) @(posedge clk);
    $display("TEST FAILED watchdog");
    $fatal(1, "watchdog");
  end

endmodule
