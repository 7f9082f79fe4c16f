// Behavioral model of one tracking channel, from the channel section of the interface specification
package bank_model_pkg;

  import lgn_pkg::*;

  localparam int unsigned CramWords = 1 << CramAddrW;

  // Code RAM contents, shared with the testbench's code RAM
  logic [CramDataW-1:0] cram_mem[CramWords];

  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic int round_away(real value);
    if (value >= 0.0) return $rtoi($floor(value + 0.5));
    return -$rtoi($floor(-value + 0.5));
  endfunction

  function automatic int wipe_cos(int k);
    return round_away(7.0 * $cos(2.0 * 3.14159265358979323846 * (real'(k) + 0.5) / 32.0));
  endfunction

  function automatic int wipe_sin(int k);
    return round_away(7.0 * $sin(2.0 * 3.14159265358979323846 * (real'(k) + 0.5) / 32.0));
  endfunction

  function automatic int saturate(longint value);
    if (value > 64'sd8388607) return 8388607;
    if (value < -64'sd8388608) return -8388608;
    return int'(value);
  endfunction

  function automatic int parity16(logic [15:0] value);
    return int'(^value);
  endfunction

  // One Fibonacci register step as the specification writes it
  function automatic logic [15:0] lfsr_step(logic [15:0] value, logic [15:0] taps, int stages);
    logic [31:0] wide;
    wide = ({16'b0, value} << 1) | 32'(parity16(value & taps));
    return 16'(wide & ((32'd1 << stages) - 1));
  endfunction

  // LFSR state of a component at a chip, as firmware computes it for a start
  typedef struct {
    logic [15:0] a;
    logic [15:0] b;
    int count;
  } lfsr_state_t;

  function automatic lfsr_state_t lfsr_at_chip(lfsr_cfg_t cfg, int chip);
    lfsr_state_t st;
    st.a = cfg.init_a;
    st.b = cfg.init_b;
    st.count = 0;
    for (int k = 1; k <= chip; k++) begin
      st.b = lfsr_step(st.b, cfg.taps_b, int'(cfg.stages_b));
      if (cfg.short_len_a != 0 && st.count == int'(cfg.short_len_a) - 1) begin
        st.a = cfg.init_a;
        st.count = 0;
      end else begin
        st.a = lfsr_step(st.a, cfg.taps_a, int'(cfg.stages_a));
        st.count++;
      end
    end
    return st;
  endfunction

  typedef struct {
    nco_update_t update;
    longint visible;
  } pending_t;

  typedef struct {
    logic [1:0] valid;
    logic [1:0][SecIndexW-1:0] amount;
    longint visible;
  } host_corr_t;

  typedef struct {
    aid_terms_t terms;
    longint visible;
  } aid_cmd_t;

  // The model reads the fields of the records it needs
  /* verilator lint_off UNUSEDSIGNAL */
  class chan_model;

    chan_t chan;
    chan_cfg_t cfg;
    logic signed [CarrFreqW-1:0] if_word;

    // Life cycle
    int state;  // 0 idle, 1 armed, 2 running
    gen_t gen;
    bit primed;
    bit start_late;
    sample_index_t start_index;
    longint last_kill;
    chan_cmd_t start_cmd;

    // NCOs
    logic [47:0] theta;
    logic [31:0] cycles;
    logic signed [57:0] freq;
    logic signed [32:0] rate;
    bit aid_on;
    logic signed [57:0] aid_freq;
    logic signed [31:0] aid_rate;
    logic [47:0] code_freq;
    logic [47:0] phi;
    longint chip;
    longint ve_epoch;
    longint start_pos;
    bit first_dump;
    bit start_partial;

    // Code generators and history of code bits by absolute chip
    lfsr_state_t lfsr[2];
    bit history[2][longint];
    int sec_index[2];
    bit sec_sync[2];

    // Accumulators, I and Q per tap
    longint acc_i[NumTaps];
    longint acc_q[NumTaps];

    pending_t pending[$];
    host_corr_t host_corr[$];
    aid_cmd_t aid_cmds[$];
    // Armed handover capture, and whether a pass has taken it
    bit capture_armed;
    bit capture_seen;
    gen_t capture_gen;
    longint capture_visible;
    // Host corrections taken by a pass wait for the next prompt epoch boundary
    bit deferred_valid[2];
    int deferred_amount[2];

    // Results
    epoch_dump_t dumps[$];
    int late_updates;
    int stale_updates;
    int late_starts;
    int applied_updates;
    int aid_taken;
    int dropped_updates;
    int two_steps;
    // Results of the last pass, read by the testbench
    bit last_pass_dumped;
    bit last_pass_late_update;
    bit last_pass_late_start;
    bit last_pass_host_taken;
    bit last_pass_processed;
    bit last_pass_dropped;
    bit last_pass_moved;
    bit last_pass_updated;
    bit last_pass_capture;
    capture_t last_capture;
    // Answer of the last command, when it answers a capture at once
    bit cmd_capture_answer;
    capture_t cmd_capture;
    meas_shadow_t last_shadow;
    bit last_shadow_valid;

    function new(chan_t number);
      chan = number;
      state = 0;
      gen = '0;
      last_kill = -1;
      late_updates = 0;
      stale_updates = 0;
      late_starts = 0;
      applied_updates = 0;
      aid_taken = 0;
      dropped_updates = 0;
      capture_armed = 0;
      two_steps = 0;
    endfunction

    function comp_cfg_t comp(int c);
      return (c == 0) ? cfg.data : cfg.pilot;
    endfunction

    function int sec_len(int c);
      return int'(comp(c).sec_len);
    endfunction

    // Code bit of chip k of the primary code, stepping the LFSR when needed
    function bit code_bit_for_chip(int c, longint abs_chip, bit from_start);
      comp_cfg_t cc;
      longint k;
      cc = comp(c);
      k  = abs_chip % longint'(cfg.code_len);
      if (cc.src == SrcMemory) begin
        return cram_mem[CramAddrW'(longint'(cc.mem_base)+k/32)][k[4:0]];
      end else if (cc.src == SrcLfsr) begin
        if (!from_start) begin
          if (k == 0) begin
            lfsr[c].a = cc.lfsr.init_a;
            lfsr[c].b = cc.lfsr.init_b;
            lfsr[c].count = 0;
          end else begin
            lfsr[c].b = lfsr_step(lfsr[c].b, cc.lfsr.taps_b, int'(cc.lfsr.stages_b));
            if (cc.lfsr.short_len_a != 0 && lfsr[c].count == int'(cc.lfsr.short_len_a) - 1) begin
              lfsr[c].a = cc.lfsr.init_a;
              lfsr[c].count = 0;
            end else begin
              lfsr[c].a = lfsr_step(lfsr[c].a, cc.lfsr.taps_a, int'(cc.lfsr.stages_a));
              lfsr[c].count++;
            end
          end
        end
        return lfsr[c].a[cc.lfsr.stages_a-1] ^ lfsr[c].b[cc.lfsr.stages_b-1];
      end
      return 1'b0;
    endfunction

    function int replica(int c, longint pos);
      comp_cfg_t cc;
      bit value;
      cc = comp(c);
      if (cc.src == SrcOff) return 0;
      if (pos < start_pos) return 1;
      value = history[c][pos/8];
      if (cc.boc && (pos % 8) >= 4) value = !value;
      return value ? -1 : 1;
    endfunction

    function bit sec_bit(int c);
      int idx;
      if (sec_len(c) < 2) return 1'b0;
      idx = sec_index[c];
      return cram_mem[CramAddrW'(int'(comp(c).sec_base)+idx/32)][idx%32];
    endfunction

    // Command taking effect at the end of cycle 'at'
    function void command(chan_cmd_t cmd, chan_cfg_t chan_cfg, logic signed [CarrFreqW-1:0] band_if,
                          longint at);
      cmd_capture_answer = 0;
      cmd_capture = '0;
      if (cmd.op == CmdAid) begin
        aid_cmd_t ac;
        if (state != 2 || cmd.gen != gen) return;
        ac.terms = cmd.aid;
        ac.visible = at;
        aid_cmds.push_back(ac);
        return;
      end
      if (cmd.op == CmdCapture) begin
        if (state != 2 || cmd.gen != gen) begin
          cmd_capture_answer = 1;
          cmd_capture.chan = chan;
          cmd_capture.gen = cmd.gen;
        end else begin
          capture_armed = 1;
          capture_seen = 0;
          capture_gen = cmd.gen;
          capture_visible = at;
        end
        return;
      end
      if (cmd.op == CmdSecCorrect) begin
        host_corr_t hc;
        if (state == 0) return;
        hc.valid   = {cmd.pilot_corr.valid, cmd.data_corr.valid};
        hc.amount  = {cmd.pilot_corr.amount, cmd.data_corr.amount};
        hc.visible = at;
        host_corr.push_back(hc);
        return;
      end
      last_kill = at;
      if (capture_armed) begin
        capture_armed = 0;
        cmd_capture_answer = 1;
        cmd_capture.chan = chan;
        cmd_capture.gen = capture_gen;
      end
      pending.delete();
      host_corr.delete();
      aid_cmds.delete();
      deferred_valid[0] = 0;
      deferred_valid[1] = 0;
      gen = cmd.gen;
      if (cmd.op == CmdStop) begin
        state = 0;
        return;
      end
      state = 1;
      primed = 0;
      cfg = chan_cfg;
      if_word = band_if;
      start_cmd = cmd;
      start_index = cmd.start_index;
    endfunction

    // NCO update registered by the bank at the end of cycle 'at'
    function bit update(nco_update_t upd, longint at);
      pending_t p;
      if (state == 0 || upd.gen != gen) begin
        stale_updates++;
        return 1'b1;
      end
      p.update  = upd;
      p.visible = at;
      pending.push_back(p);
      return 1'b0;
    endfunction

    function void start(sample_index_t index);
      chan_cmd_t cmd;
      cmd = start_cmd;
      state = 2;
      start_late = index != start_index;
      if (start_late) late_starts++;
      theta = '0;
      cycles = '0;
      freq = {cmd.carr_freq, 10'b0};
      rate = 33'(cmd.carr_rate);
      aid_on = 0;
      aid_freq = '0;
      aid_rate = '0;
      code_freq = cmd.code_freq;
      phi = cmd.code_frac;
      chip = longint'(cmd.chip);
      ve_epoch = 0;
      start_pos = 8 * chip + longint'(phi[47:45]);
      first_dump = 1;
      start_partial = start_pos != longint'(cfg.very_early_spacing);
      for (int c = 0; c < 2; c++) begin
        comp_start_t cs;
        cs = (c == 0) ? cmd.data : cmd.pilot;
        history[c].delete();
        lfsr[c].a = cs.state_a;
        lfsr[c].b = cs.state_b;
        lfsr[c].count = int'(cs.count_a);
        history[c][chip] = code_bit_for_chip(c, chip, 1'b1);
        sec_index[c] = (sec_len(c) >= 2) ? int'(cs.sec_index) : 0;
        sec_sync[c] = 0;
      end
      for (int t = 0; t < NumTaps; t++) begin
        acc_i[t] = 0;
        acc_q[t] = 0;
      end
    endfunction

    function longint position();
      return 8 * (ve_epoch * longint'(cfg.code_len) + chip) + longint'(phi[47:45]);
    endfunction

    // Pass of one sample; read is the cycle the bank reads the slot
    function void pass(sample_index_t index, iq4_t [MaxBands-1:0] band, bit meas,
                       logic [LockStatusW-1:0] lock, longint read);
      longint pos, d_early, d_very, len8, e_now, e_next, pos_next;
      int k, cv, sv, si, sq, ib, qb, half_len;
      int rep[NumTaps];
      logic signed [47:0] f;
      bit dump_aid_on;
      logic signed [AidFreqW-1:0] dump_aid_freq;
      logic signed [AidRateW-1:0] dump_aid_rate;
      logic signed [95:0] product;
      logic [47:0] fc;
      logic [48:0] phase_sum;
      logic [48:0] theta_sum;
      int cand;
      int corr[2];
      bit corr_valid[2];
      bit host_valid[2];
      int host_amount[2];

      last_pass_dumped = 0;
      last_pass_late_update = 0;
      last_pass_host_taken = 0;
      last_pass_late_start = 0;
      last_pass_processed = 0;
      last_pass_dropped = 0;
      last_pass_moved = 0;
      last_pass_capture = 0;
      last_pass_updated = 0;
      last_shadow_valid = 0;
      if (read <= last_kill) return;
      if (state == 0) begin
        if (meas) begin
          last_shadow = '0;
          last_shadow.gen = gen;
          last_shadow.lock_status = lock;
          last_shadow_valid = 1;
        end
        return;
      end

      if (state == 1) begin
        if (meas) begin
          last_shadow = '0;
          last_shadow.gen = gen;
          last_shadow.lock_status = lock;
          last_shadow_valid = 1;
        end
        // The first armed pass only primes the channel, a later one can start it
        if (!primed) begin
          primed = 1;
          return;
        end
        if (index < start_index) return;
        start(index);
        last_pass_late_start = start_late;
      end
      last_pass_processed = 1;

      f = total_freq();
      if (meas) begin
        last_shadow.running = 1;
        last_shadow.gen = gen;
        last_shadow.very_early_spacing = cfg.very_early_spacing;
        last_shadow.epoch = EpochW'(ve_epoch);
        last_shadow.chip = ChipW'(chip);
        last_shadow.code_frac = phi;
        last_shadow.carr_cycles = cycles;
        last_shadow.carr_phase = theta;
        last_shadow.carr_freq = f;
        last_shadow.lock_status = lock;
        last_shadow_valid = 1;
      end

      dump_aid_on = aid_on;
      dump_aid_freq = aid_freq[49:10];
      dump_aid_rate = aid_rate;

      // Wipe-off
      k = int'(theta[47:43]);
      cv = wipe_cos(k);
      sv = wipe_sin(k);
      si = int'(band[cfg.band[0]].i);
      sq = int'(band[cfg.band[0]].q);
      ib = si * cv + sq * sv;
      qb = sq * cv - si * sv;

      // Taps
      pos = position();
      d_early = longint'(cfg.early_spacing);
      d_very = longint'(cfg.very_early_spacing);
      len8 = 8 * longint'(cfg.code_len);
      half_len = int'(cfg.code_len) / 2;
      for (int c = 0; c < 2; c++) begin
        rep[5*c+0] = replica(c, pos);
        rep[5*c+1] = replica(c, pos - (d_very - d_early));
        rep[5*c+2] = replica(c, pos - d_very);
        rep[5*c+3] = replica(c, pos - d_very - d_early);
        rep[5*c+4] = replica(c, pos - 2 * d_very);
      end
      if (floor_div(
              pos - d_very, 8
          ) - floor_div(
              floor_div(pos - d_very, 8), longint'(cfg.code_len)
          ) * longint'(cfg.code_len) < longint'(half_len)) begin
        rep[10] = rep[2];
        rep[11] = rep[7];
      end else begin
        rep[10] = 0;
        rep[11] = 0;
      end
      for (int t = 0; t < NumTaps; t++) begin
        acc_i[t] = longint'(saturate(acc_i[t] + rep[t] * ib));
        acc_q[t] = longint'(saturate(acc_q[t] + rep[t] * qb));
      end

      // Code NCO step with the code frequency of this sample
      product = (96'(signed'(f)) - 96'(signed'(if_word))) * 96'(signed'({1'b0, cfg.code_ratio}));
      fc = 48'(code_freq + 48'(product >>> 30));
      phase_sum = {1'b0, phi} + {1'b0, fc};
      phi = phase_sum[47:0];
      if (phase_sum[48]) begin
        chip++;
        if (chip == longint'(cfg.code_len)) begin
          chip = 0;
          ve_epoch++;
        end
        for (int c = 0; c < 2; c++) begin
          longint abs_chip;
          abs_chip = ve_epoch * longint'(cfg.code_len) + chip;
          history[c][abs_chip] = code_bit_for_chip(c, abs_chip, 1'b0);
        end
      end

      // Carrier step
      theta_sum = {1'b0, theta} + {1'b0, f[47:0]};
      theta = theta_sum[47:0];
      if (theta_sum[48] && !f[47]) cycles = cycles + 1;
      if (!theta_sum[48] && f[47]) cycles = cycles - 1;
      freq = freq + 58'(rate);
      aid_freq = aid_freq + 58'(aid_rate);

      // An aiding command taken by this pass folds into the state of n + 1; a later
      // command replaces an earlier one
      cand = -1;
      for (int i = 0; i < aid_cmds.size(); i++) if (aid_cmds[i].visible <= read) cand = i;
      if (cand >= 0) begin
        aid_terms_t t;
        logic signed [57:0] new_freq;
        t = aid_cmds[cand].terms;
        for (int i = 0; i <= cand; i++) void'(aid_cmds.pop_front());
        aid_taken++;
        new_freq = 58'(signed'({t.freq, 10'b0}));
        if (!aid_on && t.on) begin
          freq = freq - new_freq;
          rate = rate - 33'(t.rate);
          aid_freq = new_freq;
          aid_rate = t.rate;
          aid_on = 1;
        end else if (aid_on && !t.on) begin
          freq = freq + aid_freq;
          rate = rate + 33'(aid_rate);
          aid_freq = '0;
          aid_rate = '0;
          aid_on = 0;
        end else if (aid_on && t.on) begin
          last_pass_moved = 1;
          aid_freq = new_freq;
          aid_rate = t.rate;
        end
      end
      if (capture_armed && capture_visible <= read) capture_seen = 1;

      // A pending update with apply index n + 1 or earlier replaces the state of n + 1
      cand = -1;
      for (int i = 0; i < pending.size(); i++) if (pending[i].visible <= read) cand = i;
      corr_valid[0] = 0;
      corr_valid[1] = 0;
      corr[0] = 0;
      corr[1] = 0;
      if (cand >= 0) begin
        nco_update_t u;
        u = pending[cand].update;
        if (u.apply_index <= index + 1) begin
          // An update computed under the other aiding state applies its corrections only
          if (u.aid_on != aid_on) begin
            stale_updates++;
            dropped_updates++;
            last_pass_dropped = 1;
          end else begin
            freq = {u.carr_freq, 10'b0};
            rate = 33'(u.carr_rate);
            code_freq = u.code_freq;
            applied_updates++;
            last_pass_updated = 1;
            if (u.apply_index <= index) begin
              late_updates++;
              last_pass_late_update = 1;
            end
          end
          if (u.data_corr.valid) begin
            corr_valid[0] = 1;
            corr[0] += int'(u.data_corr.amount);
          end
          if (u.pilot_corr.valid) begin
            corr_valid[1] = 1;
            corr[1] += int'(u.pilot_corr.amount);
          end
          for (int i = 0; i <= cand; i++) void'(pending.pop_front());
        end else begin
          for (int i = 0; i < cand; i++) void'(pending.pop_front());
        end
      end
      cand = -1;
      for (int i = 0; i < host_corr.size(); i++) if (host_corr[i].visible <= read) cand = i;
      // A later host correction replaces an earlier one of the same component
      host_valid[0] = 0;
      host_valid[1] = 0;
      if (cand >= 0) last_pass_host_taken = 1;
      for (int i = 0; i <= cand; i++) begin
        host_corr_t hc;
        hc = host_corr.pop_front();
        for (int c = 0; c < 2; c++) begin
          if (hc.valid[c]) begin
            host_valid[c]  = 1;
            host_amount[c] = int'(hc.amount[c]);
          end
        end
      end
      for (int c = 0; c < 2; c++) begin
        if (host_valid[c]) begin
          deferred_valid[c]  = 1;
          deferred_amount[c] = host_amount[c];
        end
      end

      // Epoch boundary at the prompt: the dump goes with the epoch's last sample
      pos_next = position();
      if (pos_next - pos == 2) two_steps++;
      e_now  = floor_div(pos - d_very, len8);
      e_next = floor_div(pos_next - d_very, len8);
      if (e_next > e_now) begin
        epoch_dump_t dump;
        dump = '0;
        dump.chan = chan;
        dump.gen = gen;
        dump.index = index;
        dump.epoch = EpochW'(e_now);
        dump.partial = first_dump && start_partial;
        dump.record_en = cfg.dump_record_en;
        dump.data.sec_index = SecIndexW'(sec_index[0]);
        dump.data.sec_chip = sec_bit(0);
        dump.data.sec_sync = sec_sync[0];
        dump.pilot.sec_index = SecIndexW'(sec_index[1]);
        dump.pilot.sec_chip = sec_bit(1);
        dump.pilot.sec_sync = sec_sync[1];
        dump.aid_on = dump_aid_on;
        dump.aid_freq = dump_aid_freq;
        dump.aid_rate = dump_aid_rate;
        for (int t = 0; t < NumTaps; t++) begin
          dump.acc[t].i = AccW'(acc_i[t]);
          dump.acc[t].q = AccW'(acc_q[t]);
          acc_i[t] = 0;
          acc_q[t] = 0;
        end
        dumps.push_back(dump);
        last_pass_dumped = 1;
        first_dump = 0;
        for (int c = 0; c < 2; c++) begin
          if (sec_len(c) >= 2) sec_index[c] = (sec_index[c] + 1) % sec_len(c);
          if (deferred_valid[c]) begin
            corr_valid[c] = 1;
            corr[c] += deferred_amount[c];
            deferred_valid[c] = 0;
          end
        end
      end
      for (int c = 0; c < 2; c++) begin
        if (corr_valid[c]) begin
          sec_sync[c] = 1;
          if (sec_len(c) >= 2) sec_index[c] = (sec_index[c] + corr[c]) % sec_len(c);
        end
      end

      // A pass that ends an epoch answers the capture with the state of n + 1
      if (capture_armed && capture_seen && e_next > e_now) begin
        logic signed [32:0] total_rate;
        capture_armed = 0;
        last_pass_capture = 1;
        total_rate = rate + 33'(aid_rate);
        last_capture = '0;
        last_capture.chan = chan;
        last_capture.gen = gen;
        last_capture.running = 1;
        last_capture.index = index + 1;
        last_capture.epoch = EpochW'(e_next);
        last_capture.carr_freq = total_freq();
        last_capture.carr_rate = total_rate[31:0];
        last_capture.data_sec_index = SecIndexW'(sec_index[0]);
        last_capture.data_sec_sync = sec_sync[0];
        last_capture.pilot_sec_index = SecIndexW'(sec_index[1]);
        last_capture.pilot_sec_sync = sec_sync[1];
      end
    endfunction

    function logic signed [47:0] total_freq();
      logic [57:0] sum;
      sum = freq + aid_freq;
      return sum[57:10];
    endfunction

    function chan_status_t status();
      chan_status_t st;
      st = '0;
      st.state = chan_state_e'(state);
      st.gen = gen;
      st.start_late = start_late;
      st.epoch = EpochW'(ve_epoch);
      st.chip = ChipW'(chip);
      st.code_frac = phi;
      st.carr_cycles = cycles;
      st.carr_phase = theta;
      st.aid_on = aid_on;
      st.carr_freq = total_freq();
      st.code_freq = code_freq;
      st.data_sec_index = SecIndexW'(sec_index[0]);
      st.pilot_sec_index = SecIndexW'(sec_index[1]);
      return st;
    endfunction

  endclass
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
