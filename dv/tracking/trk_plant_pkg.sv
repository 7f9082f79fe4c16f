// Correlation-domain plant for the lgn_tracking testbench
package trk_plant_pkg;

  import lgn_pkg::*;

  `include "lgn_dv_aiding.svh"

  localparam real Pi = 3.14159265358979323846;
  localparam real SampleRate = 48.0e6;
  localparam real Two48 = 281474976710656.0;
  localparam real Two58 = 288230376151711744.0;
  localparam real Two30 = 1073741824.0;
  localparam real L1Wavelength = 0.190293672798365;
  localparam int MaxSecLen = 1024;
  localparam int SubBlocks = 8;

  typedef enum int {
    SignalGpsCa,
    SignalE1,
    SignalL5
  } signal_kind_e;

  // Own generator, so that both simulators draw the same noise
  class trk_random;
    longint unsigned state;
    bit have_spare;
    real spare;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E3779B97F4A7C15;
      if (state == 0) state = 64'h1;
      have_spare = 0;
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545F4914F6CDD1D;
    endfunction

    function real uniform();
      longint unsigned value = next() >> 11;
      return (real'(value) + 0.5) / 9007199254740992.0;
    endfunction

    function bit coin();
      return next() >> 63;
    endfunction

    function real gaussian();
      real u1, u2, radius;
      if (have_spare) begin
        have_spare = 0;
        return spare;
      end
      u1 = uniform();
      u2 = uniform();
      radius = $sqrt(-2.0 * $ln(u1));
      spare = radius * $sin(2.0 * Pi * u2);
      have_spare = 1;
      return radius * $cos(2.0 * Pi * u2);
    endfunction
  endclass

  // Carrier trajectory with piecewise constant jerk, in cycles and seconds
  class trk_trajectory;
    real seg_time[$];
    real seg_phase[$];
    real seg_freq[$];
    real seg_rate[$];
    real seg_jerk[$];

    function new(real phase0, real freq0, real rate0, real jerk0);
      seg_time.push_back(0.0);
      seg_phase.push_back(phase0);
      seg_freq.push_back(freq0);
      seg_rate.push_back(rate0);
      seg_jerk.push_back(jerk0);
    endfunction

    // Segments are added in time order
    function void add_jerk(real time_s, real jerk);
      int last = seg_time.size() - 1;
      real dt = time_s - seg_time[last];
      seg_phase.push_back(phase(time_s));
      seg_freq.push_back(seg_freq[last] + seg_rate[last] * dt + seg_jerk[last] * dt * dt / 2.0);
      seg_rate.push_back(seg_rate[last] + seg_jerk[last] * dt);
      seg_jerk.push_back(jerk);
      seg_time.push_back(time_s);
    endfunction

    // Frequency step, used for false-lock and pull-in cases
    function void add_step(real time_s, real freq_step);
      int last;
      add_jerk(time_s, seg_jerk[seg_jerk.size() - 1]);
      last = seg_time.size() - 1;
      seg_freq[last] += freq_step;
    endfunction

    function int find(real time_s);
      for (int i = seg_time.size() - 1; i > 0; i--) if (time_s >= seg_time[i]) return i;
      return 0;
    endfunction

    function real phase(real time_s);
      int s = find(time_s);
      real dt = time_s - seg_time[s];
      return seg_phase[s] + seg_freq[s] * dt + seg_rate[s] * dt * dt / 2.0
             + seg_jerk[s] * dt * dt * dt / 6.0;
    endfunction

    function real freq(real time_s);
      int s = find(time_s);
      real dt = time_s - seg_time[s];
      return seg_freq[s] + seg_rate[s] * dt + seg_jerk[s] * dt * dt / 2.0;
    endfunction

    function real rate(real time_s);
      int s = find(time_s);
      return seg_rate[s] + seg_jerk[s] * (time_s - seg_time[s]);
    endfunction

    function real jerk(real time_s);
      return seg_jerk[find(time_s)];
    endfunction
  endclass

  // One carrier NCO segment between two applied updates
  typedef struct {
    longint start;
    real phase;
    real freq;
    real rate;
  } nco_segment_t;

  // Aiding command of one channel and the sample at which the bank takes it
  typedef struct {
    longint at;
    aid_terms_t terms;
    logic [AidJerkW-1:0] jerk;
  } aid_event_t;

  // Total carrier frequency and rate on both sides of a fold, cycles/sample
  typedef struct {
    longint at;
    bit on_before;
    bit on_after;
    real freq_before;
    real freq_after;
    real rate_before;
    real rate_after;
  } aid_fold_t;

  // Fate of every update of the channel's generation, with the step it made in the totals
  typedef struct {
    longint at;
    bit aid_on;
    bit applied;
    real freq_step;
    real rate_step;
  } update_record_t;

  // Aided jerks of the commands that the plants took, for the testbench's jerk port
  aid_req_t jerk_queue[$];

  // Secondary code tables in the style of the E1 and L5 pilots
  function automatic void sec_code_e1(ref bit code[$]);
    string bits = "0011100000001010110110010";
    code.delete();
    foreach (bits[i]) code.push_back(bits[i] == "1");
  endfunction

  function automatic void sec_code_l5_pilot(ref bit code[$]);
    string bits = "00000100110101001110";
    code.delete();
    foreach (bits[i]) code.push_back(bits[i] == "1");
  endfunction

  function automatic void sec_code_l5_data(ref bit code[$]);
    string bits = "0000110101";
    code.delete();
    foreach (bits[i]) code.push_back(bits[i] == "1");
  endfunction

  // Correlation function of the replica against the signal, offset in chips
  function automatic real code_corr(real offset, bit boc);
    real a = (offset < 0.0) ? -offset : offset;
    if (!boc) return (a >= 1.0) ? 0.0 : 1.0 - a;
    if (a >= 1.0) return 0.0;
    if (a <= 0.5) return 1.0 - 3.0 * a;
    return a - 1.0;
  endfunction

  function automatic logic signed [AccW-1:0] saturate(real value);
    real limit_high = 8388607.0;
    real limit_low = -8388608.0;
    if (value > limit_high) return AccW'(8388607);
    if (value < limit_low) return AccW'(-8388608);
    return AccW'($rtoi(value + ((value >= 0.0) ? 0.5 : -0.5)));
  endfunction

  // Plant of one channel
  class trk_channel_plant;
    int chan;
    gen_t gen;
    bit running;
    signal_kind_e kind;
    trk_random rng;
    trk_trajectory traj;

    // Signal and noise
    real amplitude;
    real noise_sigma;
    bit noise_on;
    real pilot_phase;
    bit data_on;
    bit pilot_on;
    bit boc;
    int epochs_per_bit;
    int bit_offset;
    bit data_bits[$];
    bit fixed_bits;

    // Code and epochs
    int code_len;
    int samples_per_epoch;
    real chip_rate;
    real code_ratio;
    int early_spacing;
    int very_early_spacing;
    real code_error;

    // Secondary codes, truth and bank view
    bit data_sec[$];
    bit pilot_sec[$];
    int data_sec_true_offset;
    int pilot_sec_true_offset;
    int data_sec_index;
    int pilot_sec_index;
    bit data_sync;
    bit pilot_sync;

    // Carrier and code NCO as the bank runs them
    longint start_index;
    nco_segment_t nco[$];
    logic signed [CarrFreqW-1:0] carr_freq_word;
    logic signed [CarrRateW-1:0] carr_rate_word;
    logic [CodeFreqW-1:0] code_freq_word;
    real code_rate;

    // Aiding state as the bank holds it, the term being aid_a58 + aid_ra (n - aid_base) in
    // 2^-58 cycles/sample
    bit aid_on;
    longint aid_base;
    longint aid_a58;
    longint aid_ra;
    aid_event_t aid_queue[$];
    aid_fold_t folds[$];
    update_record_t update_log[$];
    int aid_stale_updates;

    // Pending update, one per channel as in the bank. A floating-point loop hands its words
    // over as reals, which then replace the update's words.
    bit pending_valid;
    nco_update_t pending;
    bit pending_real;
    real pending_freq;
    real pending_rate;
    real pending_code;
    int applied_updates;
    int late_updates;
    int stale_updates;

    // Epoch sequence
    int next_epoch;
    longint next_first;
    bit partial_done;
    real last_phase_error;
    real last_freq_error;
    real last_code_error;

    // Accumulators of the last dump before rounding and saturation
    real tap_value[NumTaps][2];

    function new(int chan, longint unsigned seed);
      this.chan = chan;
      rng = new(seed + 64'(chan) * 64'd7919);
      running = 0;
      gen = '0;
      kind = SignalGpsCa;
      amplitude = 20.0;
      noise_sigma = 21.0;
      noise_on = 0;
      pilot_phase = 0.0;
      data_on = 1;
      pilot_on = 0;
      boc = 0;
      epochs_per_bit = 20;
      bit_offset = 0;
      fixed_bits = 0;
      code_len = 1023;
      samples_per_epoch = 48000;
      chip_rate = 1.023e6 / SampleRate;
      code_ratio = 697235.0 / Two30;
      early_spacing = 4;
      very_early_spacing = 8;
      code_error = 0.0;
      aid_on = 0;
      aid_base = 0;
      aid_a58 = 0;
      aid_ra = 0;
      aid_stale_updates = 0;
      data_sec_true_offset = 0;
      pilot_sec_true_offset = 0;
      traj = new(0.0, 0.0, 0.0, 0.0);
    endfunction

    // Signal styles
    function void set_kind(signal_kind_e kind);
      this.kind = kind;
      data_sec.delete();
      pilot_sec.delete();
      case (kind)
        SignalGpsCa: begin
          code_len = 1023;
          samples_per_epoch = 48000;
          chip_rate = 1.023e6 / SampleRate;
          code_ratio = 697235.0 / Two30;
          epochs_per_bit = 20;
          data_on = 1;
          pilot_on = 0;
          boc = 0;
          early_spacing = 4;
          very_early_spacing = 8;
        end
        SignalE1: begin
          code_len = 4092;
          samples_per_epoch = 192000;
          chip_rate = 1.023e6 / SampleRate;
          code_ratio = 697235.0 / Two30;
          epochs_per_bit = 1;
          data_on = 1;
          pilot_on = 1;
          boc = 1;
          // Half-chip spacing would balance early and late on the BOC side slope
          early_spacing = 1;
          very_early_spacing = 2;
          sec_code_e1(pilot_sec);
        end
        SignalL5: begin
          code_len = 10230;
          samples_per_epoch = 48000;
          chip_rate = 10.23e6 / SampleRate;
          code_ratio = 9336885.0 / Two30;
          epochs_per_bit = 10;
          data_on = 1;
          pilot_on = 1;
          boc = 0;
          early_spacing = 4;
          very_early_spacing = 8;
          sec_code_l5_data(data_sec);
          sec_code_l5_pilot(pilot_sec);
        end
        default: ;
      endcase
    endfunction

    // Carrier amplitude per sample for a C/N0, in wiped-sample units
    function void set_cn0(real cn0_dbhz, bit noise_on);
      real cn0 = 10.0 ** (cn0_dbhz / 10.0);
      this.noise_on = noise_on;
      amplitude = noise_sigma * $sqrt(2.0 * cn0 / SampleRate);
    endfunction

    function real epoch_seconds();
      return real'(samples_per_epoch) / SampleRate;
    endfunction

    function real sample_time(longint index);
      return real'(index - start_index) / SampleRate;
    endfunction

    // Start, mirrored from the channel command
    function void start(chan_cmd_t cmd, int sec_index_true_data, int sec_index_true_pilot);
      nco_segment_t seg;
      gen = cmd.gen;
      running = 1;
      start_index = longint'(cmd.start_index);
      carr_freq_word = cmd.carr_freq;
      carr_rate_word = cmd.carr_rate;
      code_freq_word = cmd.code_freq;
      code_rate = real'(cmd.code_freq) / Two48;
      seg.start = start_index;
      seg.phase = 0.0;
      seg.freq = real'(cmd.carr_freq) / Two48;
      seg.rate = real'(cmd.carr_rate) / Two58;
      nco.delete();
      nco.push_back(seg);
      pending_valid = 0;
      data_sec_index = int'(cmd.data.sec_index);
      pilot_sec_index = int'(cmd.pilot.sec_index);
      data_sec_true_offset = sec_index_true_data;
      pilot_sec_true_offset = sec_index_true_pilot;
      data_sync = 0;
      pilot_sync = 0;
      next_epoch = -1;
      next_first = start_index;
      partial_done = 0;
      applied_updates = 0;
      late_updates = 0;
      stale_updates = 0;
      aid_on = 0;
      aid_base = start_index;
      aid_a58 = 0;
      aid_ra = 0;
      aid_queue.delete();
      folds.delete();
      update_log.delete();
      aid_stale_updates = 0;
    endfunction

    function void stop();
      running = 0;
      pending_valid = 0;
      aid_queue.delete();
    endfunction

    function int nco_find(longint index);
      for (int i = nco.size() - 1; i > 0; i--) if (index >= nco[i].start) return i;
      return 0;
    endfunction

    // NCO phase in cycles at a sample, before the step of that sample
    function real nco_phase(longint index);
      int s = nco_find(index);
      real k = real'(index - nco[s].start);
      return nco[s].phase + nco[s].freq * k + nco[s].rate * k * (k - 1.0) / 2.0;
    endfunction

    function real nco_freq(longint index);
      int s = nco_find(index);
      return nco[s].freq + nco[s].rate * real'(index - nco[s].start);
    endfunction

    function real phase_error(longint index);
      return traj.phase(sample_time(index)) - nco_phase(index) + osc_phase(index);
    endfunction

    // Receiver oscillator, off unless set_oscillator is called
    bit osc_on = 0;
    trk_random osc_rng;
    real osc_white;
    real osc_walk;
    real osc_carrier_hz;
    longint osc_first;
    real osc_phase0;
    real osc_slope;
    real osc_x;
    real osc_y;

    // h0 and h-2 of the fractional frequency, the carrier the clock error multiplies, and a
    // seed of the oscillator's own so that the thermal noise draws do not move
    function void set_oscillator(real h0, real h_minus2, real carrier_hz, longint unsigned seed);
      osc_on = 1;
      osc_rng = new(seed ^ 64'h6F73_6369_6C6C_6174);
      osc_white = h0 / 2.0;
      osc_walk = 2.0 * Pi * Pi * h_minus2;
      osc_carrier_hz = carrier_hz;
      osc_first = 0;
      osc_phase0 = 0.0;
      osc_slope = 0.0;
      osc_x = 0.0;
      osc_y = 0.0;
    endfunction

    // Clock phase in carrier cycles, linear within the epoch being made
    function real osc_phase(longint index);
      if (!osc_on) return 0.0;
      return osc_phase0 + osc_slope * real'(index - osc_first);
    endfunction

    // Two-state clock model (phase x in s, frequency y) over one epoch of count samples
    function void osc_advance(longint first, longint count);
      real dt = real'(count) / SampleRate;
      real q11 = osc_white * dt + osc_walk * dt * dt * dt / 3.0;
      real q12 = osc_walk * dt * dt / 2.0;
      real q22 = osc_walk * dt;
      real l11 = $sqrt(q11);
      real l21 = (l11 > 0.0) ? q12 / l11 : 0.0;
      real l22 = $sqrt((q22 - l21 * l21 > 0.0) ? q22 - l21 * l21 : 0.0);
      real g1, g2, x_next;
      if (!osc_on) return;
      g1 = osc_rng.gaussian();
      g2 = osc_rng.gaussian();
      x_next = osc_x + osc_y * dt + l11 * g1;
      osc_y = osc_y + l21 * g1 + l22 * g2;
      osc_first = first;
      osc_phase0 = osc_x * osc_carrier_hz;
      osc_slope = (x_next - osc_x) * osc_carrier_hz / real'(count);
      osc_x = x_next;
    endfunction

    // Frequency error in cycles per sample
    function real freq_error(longint index);
      return traj.freq(sample_time(index)) / SampleRate - nco_freq(index);
    endfunction

    // Update from the DUT, checked as the bank checks it
    function void take_update(nco_update_t update);
      if (!running || update.gen != gen) begin
        stale_updates++;
        return;
      end
      pending = update;
      pending_valid = 1;
      pending_real = 0;
    endfunction

    // Update of a floating-point loop, in cycles and chips per sample
    function void take_real_update(longint apply_index, real freq, real rate, real code);
      pending = '0;
      pending.chan = chan_t'(chan);
      pending.gen = gen;
      pending.apply_index = sample_index_t'(apply_index);
      pending.aid_on = aid_on;
      pending.carr_freq = CarrFreqW'(longint'(freq * Two48));
      pending.carr_rate = CarrRateW'(longint'(rate * Two58));
      pending.code_freq = CodeFreqW'(longint'(code * Two48));
      pending_freq = freq;
      pending_rate = rate;
      pending_code = code;
      pending_valid = 1;
      pending_real = 1;
    endfunction

    // Aiding term at a sample, 2^-58 cycles/sample
    function longint aid_term(longint index);
      return aid_a58 + aid_ra * (index - aid_base);
    endfunction

    // Commands are kept in sample order, and one for a sample already passed takes the next one
    function void schedule_aid(longint at, aid_terms_t terms, logic [AidJerkW-1:0] jerk);
      aid_event_t event_word;
      int k = aid_queue.size();
      event_word.at = at;
      event_word.terms = terms;
      event_word.jerk = jerk;
      while (k > 0 && aid_queue[k-1].at > at) k--;
      aid_queue.insert(k, event_word);
    endfunction

    // New NCO segment from a sample on, with the totals given
    function void push_segment(longint at, real freq, real rate);
      nco_segment_t seg;
      seg.start = at;
      seg.phase = nco_phase(at);
      seg.freq = freq;
      seg.rate = rate;
      nco.push_back(seg);
    endfunction

    // The bank's fold of a CmdAid at sample at
    function void apply_aid(aid_event_t command, longint at);
      aid_fold_t fold;
      longint a58_now = aid_term(at);
      longint a58_new = longint'(command.terms.freq) <<< 10;
      longint ra_new = longint'(command.terms.rate);
      fold.at = at;
      fold.on_before = aid_on;
      fold.on_after = command.terms.on;
      fold.freq_before = nco_freq(at);
      fold.rate_before = nco[nco_find(at)].rate;
      fold.freq_after = fold.freq_before;
      fold.rate_after = fold.rate_before;
      if (command.terms.on) begin
        aid_req_t req;
        if (aid_on) begin
          fold.freq_after += real'(a58_new - a58_now) / Two58;
          fold.rate_after += real'(ra_new - aid_ra) / Two58;
        end else begin
          carr_freq_word -= CarrFreqW'(command.terms.freq);
          carr_rate_word -= CarrRateW'(command.terms.rate);
        end
        aid_base = at;
        aid_a58 = a58_new;
        aid_ra = ra_new;
        req.chan = chan_t'(chan);
        req.terms = command.terms;
        req.jerk = command.jerk;
        jerk_queue.push_back(req);
      end else if (aid_on) begin
        carr_freq_word += CarrFreqW'(a58_now >>> 10);
        carr_rate_word += CarrRateW'(aid_ra);
        aid_base = at;
        aid_a58 = 0;
        aid_ra = 0;
      end
      if (aid_on || command.terms.on) begin
        push_segment(at, fold.freq_after, fold.rate_after);
        folds.push_back(fold);
      end
      aid_on = command.terms.on;
    endfunction

    // Apply the pending update at its sample, or at the next one when it is late
    function void apply_update(longint at);
      update_record_t record;
      real freq, rate;
      record.at = at;
      record.aid_on = pending.aid_on;
      record.applied = (pending.aid_on == aid_on);
      record.freq_step = 0.0;
      record.rate_step = 0.0;
      pending_valid = 0;
      if (!record.applied) begin
        stale_updates++;
        aid_stale_updates++;
        update_log.push_back(record);
        return;
      end
      freq = (pending_real ? pending_freq : real'(pending.carr_freq) / Two48)
             + (aid_on ? real'(aid_term(at)) / Two58 : 0.0);
      rate = (pending_real ? pending_rate : real'(pending.carr_rate) / Two58)
             + (aid_on ? real'(aid_ra) / Two58 : 0.0);
      if (at > longint'(pending.apply_index)) late_updates++;
      record.freq_step = freq - nco_freq(at);
      record.rate_step = rate - nco[nco_find(at)].rate;
      update_log.push_back(record);
      push_segment(at, freq, rate);
      carr_freq_word = pending.carr_freq;
      carr_rate_word = pending.carr_rate;
      code_freq_word = pending.code_freq;
      code_rate = pending_real ? pending_code : real'(pending.code_freq) / Two48;
      if (pending.data_corr.valid && data_sec.size() > 1) begin
        data_sec_index = (data_sec_index + int'(pending.data_corr.amount)) % data_sec.size();
        data_sync = 1;
      end
      if (pending.pilot_corr.valid && pilot_sec.size() > 1) begin
        pilot_sec_index = (pilot_sec_index + int'(pending.pilot_corr.amount)) % pilot_sec.size();
        pilot_sync = 1;
      end
      applied_updates++;
    endfunction

    // Updates and aiding commands up to the last sample given, in sample order. A command
    // and an update on the same sample: the fold goes first and the update meets the new ON.
    function void apply_pending(longint last);
      forever begin
        longint aid_at = (aid_queue.size() > 0) ? aid_queue[0].at : last + 1;
        longint update_at = pending_valid ? longint'(pending.apply_index) : last + 1;
        if (aid_at < next_first) aid_at = next_first;
        if (update_at < next_first) update_at = next_first;
        if (aid_at > last && update_at > last) break;
        if (aid_at <= update_at) apply_aid(aid_queue.pop_front(), aid_at);
        else apply_update(update_at);
      end
    endfunction

    function bit data_bit(int epoch);
      int index;
      if (fixed_bits) return 0;
      index = (epoch + bit_offset) / epochs_per_bit;
      while (data_bits.size() <= index) data_bits.push_back(rng.coin());
      return data_bits[index];
    endfunction

    function bit is_bit_edge(int epoch);
      return ((epoch + bit_offset) % epochs_per_bit) == 0;
    endfunction

    // Sum of exp(j 2 pi e(n)) over samples first..first+count-1
    function void carrier_sum(longint first, longint count, output real sum_i, output real sum_q);
      longint block_first = first;
      sum_i = 0.0;
      sum_q = 0.0;
      for (int b = 0; b < SubBlocks; b++) begin
        longint block_end = first + (count * (b + 1)) / SubBlocks;
        longint len = block_end - block_first;
        real e0, e1, slope, mid, gain;
        if (len <= 0) continue;
        e0 = phase_error(block_first);
        e1 = phase_error(block_end - 1);
        slope = (len > 1) ? (e1 - e0) / real'(len - 1) : 0.0;
        mid = e0 + slope * real'(len - 1) / 2.0;
        if (slope * slope < 1.0e-24) gain = real'(len);
        else gain = $sin(Pi * real'(len) * slope) / $sin(Pi * slope);
        sum_i += gain * $cos(2.0 * Pi * mid);
        sum_q += gain * $sin(2.0 * Pi * mid);
        block_first = block_end;
      end
    endfunction

    function real noise(longint count);
      if (!noise_on) return 0.0;
      return noise_sigma * $sqrt(real'(count)) * rng.gaussian();
    endfunction

    // Next epoch dump, including the partial one after a start
    function epoch_dump_t make_dump();
      epoch_dump_t dump;
      longint first = next_first;
      longint count = samples_per_epoch;
      longint half;
      longint last;
      real h1_i, h1_q, h2_i, h2_q;
      real tap_offset[5];
      real data_sign, pilot_sign;
      real rot_i, rot_q;
      int true_data_sec, true_pilot_sec;

      dump = '0;
      dump.chan = chan_t'(chan);
      dump.gen = gen;

      // Partial first epoch, a few samples long
      if (!partial_done) begin
        last = first + 7;
        dump.index = sample_index_t'(last);
        dump.epoch = '1;
        dump.partial = 1'b1;
        for (int t = 0; t < NumTaps; t++) begin
          dump.acc[t].i = AccW'($rtoi(rng.gaussian() * 1000.0));
          dump.acc[t].q = AccW'($rtoi(rng.gaussian() * 1000.0));
        end
        dump.data.sec_index = SecIndexW'(data_sec_index);
        dump.pilot.sec_index = SecIndexW'(pilot_sec_index);
        apply_pending(last);
        next_first = last + 1;
        next_epoch = 0;
        partial_done = 1;
        return dump;
      end

      last = first + count - 1;
      half = (count * longint'(code_len / 2)) / longint'(code_len);

      // Segments that ended before this epoch are no longer needed
      while (nco.size() > 1 && nco[1].start <= first) void'(nco.pop_front());
      apply_pending(last);

      // Carrier
      osc_advance(first, count);
      carrier_sum(first, half, h1_i, h1_q);
      carrier_sum(first + half, count - half, h2_i, h2_q);
      last_phase_error = phase_error(first + count / 2);
      last_freq_error = freq_error(first + count / 2);

      // Code error advances at the midpoint rates
      begin
        longint mid = first + count / 2;
        real true_rate = chip_rate + traj.freq(sample_time(mid)) / SampleRate * code_ratio;
        real nco_rate = code_rate + nco_freq(mid) * code_ratio;
        code_error += (nco_rate - true_rate) * real'(count) / 2.0;
        last_code_error = code_error;
        tap_offset[0] = code_error + real'(very_early_spacing) / 8.0;
        tap_offset[1] = code_error + real'(early_spacing) / 8.0;
        tap_offset[2] = code_error;
        tap_offset[3] = code_error - real'(early_spacing) / 8.0;
        tap_offset[4] = code_error - real'(very_early_spacing) / 8.0;
        code_error += (nco_rate - true_rate) * real'(count) / 2.0;
      end

      // Modulation of this epoch
      true_data_sec = 0;
      true_pilot_sec = 0;
      data_sign = data_bit(next_epoch) ? -1.0 : 1.0;
      if (data_sec.size() > 1) begin
        true_data_sec = (next_epoch + data_sec_true_offset) % data_sec.size();
        if (data_sec[true_data_sec]) data_sign = -data_sign;
      end
      pilot_sign = 1.0;
      if (pilot_sec.size() > 1) begin
        true_pilot_sec = (next_epoch + pilot_sec_true_offset) % pilot_sec.size();
        if (pilot_sec[true_pilot_sec]) pilot_sign = -1.0;
      end

      // Data taps and half prompt
      for (int t = 0; t < 5; t++) begin
        real g = data_on ? amplitude * data_sign * code_corr(tap_offset[t], boc) : 0.0;
        tap_value[TapDataVe+t][0] = g * (h1_i + h2_i) + noise(count);
        tap_value[TapDataVe+t][1] = g * (h1_q + h2_q) + noise(count);
      end
      begin
        real g = data_on ? amplitude * data_sign * code_corr(tap_offset[2], boc) : 0.0;
        real n1_i = noise(half);
        real n1_q = noise(half);
        real n2_i = noise(count - half);
        real n2_q = noise(count - half);
        tap_value[TapDataHalf][0] = g * h1_i + n1_i;
        tap_value[TapDataHalf][1] = g * h1_q + n1_q;
        tap_value[TapDataP][0] = g * (h1_i + h2_i) + n1_i + n2_i;
        tap_value[TapDataP][1] = g * (h1_q + h2_q) + n1_q + n2_q;
      end

      // Pilot taps, rotated by the pilot's carrier offset
      rot_i = $cos(2.0 * Pi * pilot_phase);
      rot_q = $sin(2.0 * Pi * pilot_phase);
      for (int t = 0; t < 5; t++) begin
        real g = pilot_on ? amplitude * pilot_sign * code_corr(tap_offset[t], boc) : 0.0;
        real s_i = h1_i + h2_i;
        real s_q = h1_q + h2_q;
        tap_value[TapPilotVe+t][0] = g * (s_i * rot_i - s_q * rot_q) + noise(count);
        tap_value[TapPilotVe+t][1] = g * (s_q * rot_i + s_i * rot_q) + noise(count);
      end
      begin
        real g = pilot_on ? amplitude * pilot_sign * code_corr(tap_offset[2], boc) : 0.0;
        real n1_i = noise(half);
        real n1_q = noise(half);
        real n2_i = noise(count - half);
        real n2_q = noise(count - half);
        real s_i = h1_i + h2_i;
        real s_q = h1_q + h2_q;
        tap_value[TapPilotHalf][0] = g * (h1_i * rot_i - h1_q * rot_q) + n1_i;
        tap_value[TapPilotHalf][1] = g * (h1_q * rot_i + h1_i * rot_q) + n1_q;
        tap_value[TapPilotP][0] = g * (s_i * rot_i - s_q * rot_q) + n1_i + n2_i;
        tap_value[TapPilotP][1] = g * (s_q * rot_i + s_i * rot_q) + n1_q + n2_q;
      end

      // A component whose source is off has replica 0, so the bank dumps zero on its taps. The
      // noise above is still drawn, which keeps the other component's noise as it was.
      for (int t = 0; t < NumTaps; t++) begin
        bit pilot_tap = (t >= int'(TapPilotVe) && t <= int'(TapPilotVl)) || t == int'(TapPilotHalf);
        if (pilot_tap ? !pilot_on : !data_on) begin
          tap_value[t][0] = 0.0;
          tap_value[t][1] = 0.0;
        end
      end

      // Accumulator words
      for (int t = 0; t < NumTaps; t++) begin
        dump.acc[t].i = saturate(tap_value[t][0]);
        dump.acc[t].q = saturate(tap_value[t][1]);
      end

      // Bookkeeping fields
      dump.index = sample_index_t'(last);
      dump.epoch = EpochW'(next_epoch);
      dump.partial = 1'b0;
      dump.aid_on = aid_on;
      dump.aid_freq = AidFreqW'(aid_term(last) >>> 10);
      dump.aid_rate = AidRateW'(aid_ra);
      dump.data.sec_index = SecIndexW'(data_sec_index);
      dump.data.sec_chip = (data_sec.size() > 1) ? data_sec[data_sec_index] : 1'b0;
      dump.data.sec_sync = data_sync;
      dump.pilot.sec_index = SecIndexW'(pilot_sec_index);
      dump.pilot.sec_chip = (pilot_sec.size() > 1) ? pilot_sec[pilot_sec_index] : 1'b0;
      dump.pilot.sec_sync = pilot_sync;

      // Advance to the next epoch
      if (data_sec.size() > 1) data_sec_index = (data_sec_index + 1) % data_sec.size();
      if (pilot_sec.size() > 1) pilot_sec_index = (pilot_sec_index + 1) % pilot_sec.size();
      next_first = last + 1;
      next_epoch++;
      return dump;
    endfunction
  endclass

  // Line-of-sight truth of a plant's trajectory for the aiding source, less the part of the
  // carrier that aiding does not see (the receiver's own clock, say)
  class trk_los_truth extends lgn_los_truth;
    trk_trajectory traj;
    real base_hz;

    function new(trk_trajectory traj, real base_hz);
      this.traj = traj;
      this.base_hz = base_hz;
    endfunction

    virtual function real doppler_hz(real time_s);
      return traj.freq(time_s) - base_hz;
    endfunction

    virtual function real rate_hz_s(real time_s);
      return traj.rate(time_s);
    endfunction

    virtual function real jerk_m_s3(real time_s);
      return traj.jerk(time_s) * L1Wavelength;
    endfunction
  endclass

  // Records of a source that the bank takes from sample first up to, not including, sample
  // stop, one every source period. The record taken at a sample was measured the source's
  // latency earlier. With rate_only the frequency term is sent as zero.
  function automatic int schedule_source(trk_channel_plant plant, lgn_aid_source source,
                                         longint first, longint stop, bit rate_only = 0);
    longint step = longint'(source.period_s * SampleRate);
    int count = 0;
    for (longint at = first; at < stop; at += step) begin
      lgn_aid_record record = source.measure(plant.sample_time(at) - source.latency_s);
      aid_terms_t terms;
      terms.on = record.on;
      terms.freq = rate_only ? '0 : AidFreqW'(record.freq);
      terms.rate = AidRateW'(record.rate);
      plant.schedule_aid(at, terms, AidJerkW'(record.jerk));
      count++;
    end
    return count;
  endfunction

  function automatic void schedule_off(trk_channel_plant plant, longint at);
    aid_terms_t terms = '0;
    plant.schedule_aid(at, terms, '0);
  endfunction

endpackage
