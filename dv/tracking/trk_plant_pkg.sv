// Correlation-domain plant for the lgn_tracking testbench
package trk_plant_pkg;

  import lgn_pkg::*;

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
  endclass

  // One carrier NCO segment between two applied updates
  typedef struct {
    longint start;
    real phase;
    real freq;
    real rate;
  } nco_segment_t;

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

    // Aiding term, folded into or out of the loop word at the first sample of an epoch
    bit aid_on;
    logic signed [AidFreqW-1:0] aid_word;
    int aid_toggle_epoch;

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
      aid_word = '0;
      aid_toggle_epoch = -1;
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
    endfunction

    function void stop();
      running = 0;
      pending_valid = 0;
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
      return traj.phase(sample_time(index)) - nco_phase(index);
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

    // Apply a pending update whose sample lies at or before the last sample given
    function void apply_pending(longint last);
      nco_segment_t seg;
      longint at;
      if (!pending_valid) return;
      at = longint'(pending.apply_index);
      if (at > last) return;
      if (at < next_first) begin
        at = next_first;
        late_updates++;
      end
      if (pending.aid_on != aid_on) begin
        stale_updates++;
        pending_valid = 0;
        return;
      end
      seg.start = at;
      seg.phase = nco_phase(at);
      seg.freq = (pending_real ? pending_freq : real'(pending.carr_freq) / Two48)
                 + (aid_on ? real'(aid_word) / Two48 : 0.0);
      seg.rate = pending_real ? pending_rate : real'(pending.carr_rate) / Two58;
      while (nco.size() > 2) void'(nco.pop_front());
      nco.push_back(seg);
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
      pending_valid = 0;
      applied_updates++;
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

      // Aiding on or off keeps the total frequency, so the loop word takes the step
      if (next_epoch == aid_toggle_epoch) begin
        nco_segment_t seg;
        seg.start = first;
        seg.phase = nco_phase(first);
        seg.freq = nco_freq(first);
        seg.rate = nco[nco_find(first)].rate;
        while (nco.size() > 2) void'(nco.pop_front());
        nco.push_back(seg);
        aid_on = !aid_on;
        carr_freq_word = aid_on ? carr_freq_word - CarrFreqW'(aid_word) : carr_freq_word + CarrFreqW'(aid_word);
        aid_toggle_epoch = -1;
      end
      apply_pending(last);

      // Carrier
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
      dump.aid_freq = aid_word;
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

endpackage
