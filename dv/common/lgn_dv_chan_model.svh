// Channel setup, code RAM shadow and the channel reference model

typedef struct {
  logic [RegAddrW-1:0] addr;
  logic [RegDataW-1:0] data;
} lgn_reg_write_t;

// Code RAM contents as the host wrote them
class lgn_cram_shadow;
  bit [31:0] words[int unsigned];

  function bit chip(int unsigned base, int unsigned k);
    int unsigned address;
    address = (base + k / 32) % (1 << CramAddrW);
    if (!words.exists(address)) return 0;
    return words[address][k%32];
  endfunction

  // Bits of `length` chips from `base`, as host writes
  function void pack(int unsigned base, const ref bit bits[], input int unsigned length,
                     ref lgn_reg_write_t writes[$]);
    int unsigned count;
    lgn_reg_write_t w;
    count = (length + 31) / 32;
    for (int unsigned word = 0; word < count; word++) begin
      bit [31:0] value;
      value = 0;
      for (int unsigned b = 0; b < 32; b++) if (word * 32 + b < length) value[b] = bits[word*32+b];
      words[base+word] = value;
      w.addr = RegionCodeRam + 4 * (base + word);
      w.data = value;
      writes.push_back(w);
    end
  endfunction
endclass

class lgn_comp_setup;
  int unsigned src;
  bit boc;
  int unsigned taps_a, taps_b;
  int unsigned stages_a, stages_b;
  int unsigned init_a, init_b;
  int unsigned short_len_a;
  int unsigned mem_base;
  int unsigned sec_base;
  int unsigned sec_len;
  int unsigned start_state_a, start_state_b, start_count_a;
  int unsigned sec_index;

  function new();
    src = 0;
    boc = 0;
    taps_a = 0;
    taps_b = 0;
    stages_a = 1;
    stages_b = 1;
    init_a = 0;
    init_b = 0;
    short_len_a = 0;
    mem_base = 0;
    sec_base = 0;
    sec_len = 0;
    start_state_a = 0;
    start_state_b = 0;
    start_count_a = 0;
    sec_index = 0;
  endfunction

  function void copy(lgn_comp_setup other);
    src = other.src;
    boc = other.boc;
    taps_a = other.taps_a;
    taps_b = other.taps_b;
    stages_a = other.stages_a;
    stages_b = other.stages_b;
    init_a = other.init_a;
    init_b = other.init_b;
    short_len_a = other.short_len_a;
    mem_base = other.mem_base;
    sec_base = other.sec_base;
    sec_len = other.sec_len;
    start_state_a = other.start_state_a;
    start_state_b = other.start_state_b;
    start_count_a = other.start_count_a;
    sec_index = other.sec_index;
  endfunction

  function lgn_lfsr_code_cfg lfsr();
    lgn_lfsr_code_cfg cfg;
    cfg = new();
    cfg.taps_a = taps_a;
    cfg.taps_b = taps_b;
    cfg.stages_a = stages_a;
    cfg.stages_b = stages_b;
    cfg.init_a = init_a;
    cfg.init_b = init_b;
    cfg.short_len_a = short_len_a;
    return cfg;
  endfunction

  function void use_lfsr(lgn_lfsr_code_cfg cfg);
    src = 1;
    taps_a = cfg.taps_a;
    taps_b = cfg.taps_b;
    stages_a = cfg.stages_a;
    stages_b = cfg.stages_b;
    init_a = cfg.init_a;
    init_b = cfg.init_b;
    short_len_a = cfg.short_len_a;
  endfunction
endclass

class lgn_chan_setup;
  int unsigned chan;
  int unsigned band;
  int unsigned code_len;
  int unsigned early;
  int unsigned very_early;
  int unsigned code_ratio;
  bit record_en;
  lgn_comp_setup comp[2];

  longint unsigned start_index;
  longint carr_freq;
  int carr_rate;
  longint unsigned code_freq;
  int unsigned chip;
  longint unsigned code_frac;

  function new(int unsigned chan);
    this.chan = chan;
    band = 0;
    code_len = 1023;
    early = 4;
    very_early = 8;
    code_ratio = 0;
    record_en = 0;
    comp[0] = new();
    comp[1] = new();
    start_index = 0;
    carr_freq = 0;
    carr_rate = 0;
    code_freq = 0;
    chip = 0;
    code_frac = 0;
  endfunction

  function logic [RegAddrW-1:0] base();
    return RegionChannel + 20'(chan * 'h100);
  endfunction

  function void add(ref lgn_reg_write_t writes[$], input int unsigned offset,
                    input logic [31:0] data);
    lgn_reg_write_t w;
    w.addr = base() + 20'(offset);
    w.data = data;
    writes.push_back(w);
  endfunction

  // LFSR start states for the start chip, computed by stepping from the initial states
  function void compute_start_states();
    foreach (comp[c]) begin
      if (comp[c].src == 1) begin
        int unsigned a, b, n;
        comp[c].lfsr().state_at(chip, a, b, n);
        comp[c].start_state_a = a;
        comp[c].start_state_b = b;
        comp[c].start_count_a = n;
      end
    end
  endfunction

  function void copy(lgn_chan_setup other);
    band = other.band;
    code_len = other.code_len;
    early = other.early;
    very_early = other.very_early;
    code_ratio = other.code_ratio;
    record_en = other.record_en;
    comp = other.comp;
    start_index = other.start_index;
    carr_freq = other.carr_freq;
    carr_rate = other.carr_rate;
    code_freq = other.code_freq;
    chip = other.chip;
    code_frac = other.code_frac;
  endfunction

  function void config_writes(ref lgn_reg_write_t writes[$]);
    add(writes, 'h00, {11'd0, 5'(very_early), 3'd0, 5'(early), 3'd0, record_en, 2'd0, 2'(band)});
    add(writes, 'h04, 32'(code_len));
    add(writes, 'h08, 32'(code_ratio));
    foreach (comp[c]) begin
      int unsigned o;
      o = (c == 0) ? 'h20 : 'h40;
      add(writes, o + 'h00, {
          3'd0,
          5'(comp[c].stages_b),
          3'd0,
          5'(comp[c].stages_a),
          11'd0,
          comp[c].boc,
          2'd0,
          2'(comp[c].src)
          });
      add(writes, o + 'h04, {16'(comp[c].taps_b), 16'(comp[c].taps_a)});
      add(writes, o + 'h08, {16'(comp[c].init_b), 16'(comp[c].init_a)});
      add(writes, o + 'h0C, 32'(comp[c].short_len_a));
      add(writes, o + 'h10, 32'(comp[c].mem_base));
      add(writes, o + 'h14, {5'd0, 11'(comp[c].sec_len), 2'd0, 14'(comp[c].sec_base)});
      add(writes, o + 'h18, {16'(comp[c].start_state_b), 16'(comp[c].start_state_a)});
      add(writes, o + 'h1C, {6'd0, 10'(comp[c].sec_index), 2'd0, 14'(comp[c].start_count_a)});
    end
  endfunction

  function void start_writes(ref lgn_reg_write_t writes[$]);
    logic [47:0] freq;
    freq = 48'(carr_freq);
    add(writes, 'h60, start_index[31:0]);
    add(writes, 'h64, start_index[63:32]);
    add(writes, 'h68, freq[31:0]);
    add(writes, 'h6C, {16'd0, freq[47:32]});
    add(writes, 'h70, 32'(carr_rate));
    add(writes, 'h74, code_freq[31:0]);
    add(writes, 'h78, {16'd0, code_freq[47:32]});
    add(writes, 'h7C, 32'(chip));
    add(writes, 'h80, code_frac[31:0]);
    add(writes, 'h84, {16'd0, code_frac[47:32]});
  endfunction
endclass

// One expected dump, with the taps whose value the specification defines
class lgn_dump_exp;
  epoch_dump_t dump;
  bit [NumTaps-1:0] defined;

  function string describe();
    return $sformatf(
        "chan %0d gen %0d index %0d epoch %0d partial %0b",
        dump.chan,
        dump.gen,
        dump.index,
        dump.epoch,
        dump.partial
    );
  endfunction
endclass

// Start or stop that the model takes when it reaches sample `index`
class lgn_model_action;
  longint index;
  int unsigned chan;
  bit stop;
  gen_t gen;
  lgn_chan_setup setup;
  bit [1:0] correct;  // secondary correction of data [0] and pilot [1] instead of a start
  int unsigned amount_data;
  int unsigned amount_pilot;
  bit aid;  // aiding terms instead of a start
  aid_terms_t terms;
  bit capture;  // handover capture instead of a start

  function new();
    correct = 0;
    aid = 0;
    capture = 0;
  endfunction
endclass

// Channel state at the start of one sample, as the status snapshot shows it
typedef struct {
  longint index;
  longint epoch_ve;
  longint code_pos;
  int cycles;
  longint theta;
  longint freq;
  int unsigned sec_data;
  int unsigned sec_pilot;
} lgn_chan_state_t;

class lgn_update_pending;
  nco_update_t update;
endclass

// Source state at the first sample of a primary epoch, for a handover
class lgn_capture;
  bit running;
  longint index;
  longint epoch;
  longint freq;
  longint rate;
  int unsigned sec_index[2];
  bit sec_sync[2];
endclass

typedef class lgn_chan_model;

// L1 to L5 handover: the target's start from the source's capture
class lgn_handover;
  lgn_chan_setup target;  // configuration and start registers of the target at the write
  lgn_chan_model target_model;
  gen_t target_gen;
  longint offset;
  int unsigned epoch_length;  // source epoch in L5 epochs
  int unsigned skip;
  bit source_tracking;  // tracking's sync view of the source: phase lock, no false lock
  bit bit_sync;
  int unsigned bit_period;
  int unsigned bit_phase;
  longint if_l1;
  longint if_l5;

  bit answered;
  bit refused;
  int unsigned retries;
  lgn_capture capture;
  lgn_chan_setup start;  // the target's start, once answered
  int phase;  // source epoch phase p, -1 without sync

  function new(lgn_chan_setup target, lgn_chan_model target_model, gen_t target_gen);
    this.target = target;
    this.target_model = target_model;
    this.target_gen = target_gen;
    offset = 0;
    source_tracking = 1;
    epoch_length = 1;
    skip = 0;
    bit_sync = 0;
    bit_period = 0;
    bit_phase = 0;
    answered = 0;
    refused = 0;
    retries = 0;
    phase = -1;
  endfunction

  static function longint to_l5_freq(longint f, longint if_l1, longint if_l5);
    longint difference;
    logic signed [127:0] product;
    difference = lgn_chan_model::sign_extend(f, 48) - lgn_chan_model::sign_extend(if_l1, 48);
    product = 128'(difference) * 128'sd801820193 + (128'sd1 <<< 29);
    return lgn_chan_model::sign_extend(if_l5 + longint'(product >>> 30), 48);
  endfunction

  static function longint to_l5_rate(longint rate);
    logic signed [127:0] product;
    product = 128'(rate) * 128'sd801820193 + (128'sd1 <<< 29);
    return lgn_chan_model::sign_extend(longint'(product >>> 30), 32);
  endfunction

  // Bank answer; arms the target model on an answer of a running source
  function void take(lgn_capture cap);
    longint epoch;
    answered = 1;
    capture = cap;
    if (!cap.running || !source_tracking) begin
      refused = 1;
      return;
    end
    epoch = cap.epoch & ((64'd1 << EpochW) - 1);
    if (cap.sec_sync[1]) phase = cap.sec_index[1];
    else if (cap.sec_sync[0]) phase = cap.sec_index[0];
    else if (bit_sync && bit_period >= 1)
      phase = int'(lgn_chan_model::floor_mod(epoch - bit_phase, bit_period));
    else phase = -1;
    start = new(target.chan);
    start.copy(target);
    start.start_index = cap.index + offset;
    start.carr_freq = to_l5_freq(cap.freq, if_l1, if_l5);
    start.carr_rate = int'(to_l5_rate(cap.rate));
    start.chip = 0;
    start.code_frac = 0;
    foreach (start.comp[c]) begin
      lgn_comp_setup comp;
      comp = new();
      comp.copy(target.comp[c]);
      if (comp.sec_len < 2) comp.sec_index = 0;
      else if (phase >= 0)
        comp.sec_index = (phase * ((epoch_length == 0) ? 1 : epoch_length) + skip) % comp.sec_len;
      start.comp[c] = comp;
    end
    target_model.arm(start, target_gen);
  endfunction
endclass

// Channel arithmetic as the channel section defines it, one sample at a time
class lgn_chan_model;
  int unsigned                     chan;
  lgn_chan_setup                   setup;
  lgn_cram_shadow                  cram;
  longint                          if_word                        [LgnNumBands];

  bit                              armed;
  bit                              running;
  gen_t                            gen;
  bit                              first_dump;
  bit                              first_partial;

  // carrier NCO
  longint unsigned                 theta;
  int                              cycles;
  longint                          freq_loop;  // F, 58-bit signed
  longint                          rate;  // R
  // aiding: ON, A58 (A at 2^-58, modulo 2^58) and Ra
  bit                              aid_on;
  longint                          aid58;
  longint                          aid_rate;
  bit                              dump_aid_on;
  longint                          dump_aid_freq;
  longint                          dump_aid_rate;
  int unsigned                     stale_updates;
  // handover capture from sample capture_from on
  bit                              capture_armed;
  bit                              capture_next;
  longint                          capture_from;
  lgn_capture                      captured;
  lgn_handover                     handover;  // waiting for this channel's capture
  longint                          capture_epoch;
  // code NCO
  longint unsigned                 code_word;
  longint unsigned                 code_pos;  // chip * 2^48 + phi
  longint                          epoch_ve;
  longint                          g_now;
  longint                          g_start;

  // code tables
  bit                              primary                        [          2] [];
  bit                              first_epoch                    [          2] [];
  bit                              sec_bits                       [          2] [];
  int unsigned                     sec_index                      [          2];
  bit                              sec_sync                       [          2];
  // Host corrections wait for the next prompt epoch boundary
  bit                              host_pending                   [          2];
  int unsigned                     host_amount                    [          2];

  longint                          acc_i                          [    NumTaps];
  longint                          acc_q                          [    NumTaps];
  bit                [NumTaps-1:0] defined;

  lgn_update_pending               pending;
  lgn_dump_exp                     expected                       [          $];
  lgn_chan_state_t                 history                        [          $];
  longint                          history_from;
  longint                          history_to;
  longint                          history_stride;
  longint                          processed;

  static int                       cos_table                      [         32];
  static int                       sin_table                      [         32];
  static bit                       tables_done                                      = 0;

  function new(int unsigned chan, lgn_cram_shadow cram);
    this.chan = chan;
    this.cram = cram;
    armed = 0;
    running = 0;
    gen = 0;
    pending = null;
    processed = 0;
    history_from = 0;
    history_to = -1;
    history_stride = 1;
    stale_updates = 0;
    aid_on = 0;
    aid58 = 0;
    aid_rate = 0;
    capture_armed = 0;
    capture_next = 0;
    captured = null;
    handover = null;
    foreach (if_word[b]) if_word[b] = 0;
    if (!tables_done) build_tables();
  endfunction

  static function int round_away(real x);
    return (x >= 0.0) ? int'($floor(x + 0.5)) : -int'($floor(-x + 0.5));
  endfunction

  static function void build_tables();
    for (int k = 0; k < 32; k++) begin
      cos_table[k] = round_away(7.0 * $cos(2.0 * LgnPi * (real'(k) + 0.5) / 32.0));
      sin_table[k] = round_away(7.0 * $sin(2.0 * LgnPi * (real'(k) + 0.5) / 32.0));
    end
    tables_done = 1;
  endfunction

  static function longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  static function longint floor_mod(longint a, longint b);
    return a - floor_div(a, b) * b;
  endfunction

  static function longint sign_extend(longint value, int width);
    longint shifted;
    shifted = value <<< (64 - width);
    return shifted >>> (64 - width);
  endfunction

  function void clear_acc();
    foreach (acc_i[t]) begin
      acc_i[t] = 0;
      acc_q[t] = 0;
    end
    defined = '1;
  endfunction

  // Start (or restart) with a new generation; takes effect at setup.start_index
  function void arm(lgn_chan_setup s, gen_t new_gen);
    setup = s;
    gen = new_gen;
    armed = 1;
    running = 0;
    pending = null;
    host_pending = '{0, 0};
    end_capture();
  endfunction

  function void stop(gen_t new_gen);
    gen = new_gen;
    armed = 0;
    running = 0;
    pending = null;
    host_pending = '{0, 0};
    end_capture();
  endfunction

  // A capture outstanding when the channel stops or restarts ends with running clear
  function void end_capture();
    if (!capture_armed) return;
    capture_armed = 0;
    capture_next = 0;
    captured = new();
    captured.running = 0;
    answer_handover();
  endfunction

  // A capture of epoch count 0 or 1 is asked for again by channel control
  function void answer_handover();
    if (handover == null) return;
    if (captured.running && (captured.epoch & 64'hFFFF) <= 1) begin
      handover.retries++;
      return;
    end
    handover.take(captured);
    handover = null;
  endfunction

  // Capture command that the bank takes before sample `from`
  function void arm_capture(longint from, gen_t cmd_gen);
    captured = null;
    if (!running || cmd_gen != gen) begin
      captured = new();
      captured.running = 0;
      answer_handover();
      return;
    end
    capture_armed = 1;
    capture_next = 0;
    capture_from = from;
  endfunction

  function longint total_freq();
    return sign_extend(freq_loop + aid58, 58) >>> 10;
  endfunction

  function longint total_rate();
    return sign_extend(rate + aid_rate, 32);
  endfunction

  // Aiding command of the channel's generation, taken on the sample about to be processed.
  // Enable and disable fold the terms between the loop words and the aiding words, so the
  // total frequency and rate stay as they were.
  function void take_aid(aid_terms_t terms, gen_t cmd_gen);
    longint freq58, new_rate;
    if (cmd_gen != gen || !running) return;
    freq58 = longint'(terms.freq) <<< 10;
    new_rate = longint'(terms.rate);
    if (terms.on && !aid_on) begin
      freq_loop = sign_extend(freq_loop - freq58, 58);
      rate = sign_extend(rate - new_rate, 32);
      aid58 = freq58;
      aid_rate = new_rate;
      aid_on = 1;
    end else if (!terms.on && aid_on) begin
      freq_loop = sign_extend(freq_loop + aid58, 58);
      rate = sign_extend(rate + aid_rate, 32);
      aid58 = 0;
      aid_rate = 0;
      aid_on = 0;
    end else if (terms.on) begin
      aid58 = freq58;
      aid_rate = new_rate;
    end
  endfunction

  function void load_codes();
    foreach (setup.comp[c]) begin
      lgn_comp_setup comp;
      comp = setup.comp[c];
      primary[c] = new[setup.code_len];
      first_epoch[c] = new[setup.code_len];
      if (comp.src == 1) begin
        comp.lfsr().epoch_chips(setup.code_len, primary[c]);
        comp.lfsr().chips_from(setup.chip, setup.code_len, comp.start_state_a, comp.start_state_b,
                               comp.start_count_a, first_epoch[c]);
      end else if (comp.src == 2) begin
        for (int unsigned k = 0; k < setup.code_len; k++)
        primary[c][k] = cram.chip(comp.mem_base, k);
        first_epoch[c] = primary[c];
      end
      if (comp.sec_len >= 2) begin
        sec_bits[c] = new[comp.sec_len];
        for (int unsigned j = 0; j < comp.sec_len; j++)
        sec_bits[c][j] = cram.chip(comp.sec_base, j);
        sec_index[c] = comp.sec_index % comp.sec_len;
      end else begin
        sec_bits[c] = new[1];
        sec_bits[c][0] = 0;
        sec_index[c] = 0;
      end
      sec_sync[c] = 0;
    end
  endfunction

  function void begin_run();
    armed   = 0;
    running = 1;
    load_codes();
    theta = 0;
    cycles = 0;
    freq_loop = sign_extend(setup.carr_freq, 48) <<< 10;
    rate = longint'(setup.carr_rate);
    aid_on = 0;
    aid58 = 0;
    aid_rate = 0;
    code_word = setup.code_freq;
    code_pos = (longint'(setup.chip) << 48) | (setup.code_frac & 48'hFFFF_FFFF_FFFF);
    epoch_ve = 0;
    g_now = longint'(code_pos >> 45);
    g_start = g_now;
    first_dump = 1;
    first_partial = floor_mod(g_now - setup.very_early, 8 * setup.code_len) != 0;
    clear_acc();
  endfunction

  // Replica of component `c` at eighth-chip `p`; clears `ok` where it is not defined
  function int replica(int c, longint p, inout bit ok);
    longint chip_abs;
    int unsigned k;
    bit level;
    if (setup.comp[c].src == 0) return 0;
    if (p < g_start) begin
      ok = 0;
      return 0;
    end
    chip_abs = p >> 3;
    k = int'(chip_abs % setup.code_len);
    level = (chip_abs < setup.code_len) ? first_epoch[c][k] : primary[c][k];
    if (setup.comp[c].boc && (p & 7) >= 4) level ^= 1'b1;
    return level ? -1 : 1;
  endfunction

  static function longint saturate(longint x);
    if (x > 8388607) return 8388607;
    if (x < -8388608) return -8388608;
    return x;
  endfunction

  function void take_update(nco_update_t update);
    lgn_update_pending p;
    p = new();
    p.update = update;
    pending = p;
  endfunction

  function void apply_update();
    nco_update_t u;
    u = pending.update;
    pending = null;
    if (u.gen != gen || !running) return;

    // an update made under the other aiding state keeps only its secondary corrections
    if (u.aid_on != aid_on) stale_updates++;
    else begin
      freq_loop = longint'(u.carr_freq) <<< 10;
      rate = longint'(u.carr_rate);
      code_word = u.code_freq;
    end
    if (u.data_corr.valid) correct(0, u.data_corr.amount);
    if (u.pilot_corr.valid) correct(1, u.pilot_corr.amount);
  endfunction

  // A host correction seen by the processing of a sample is added at the first prompt epoch
  // boundary from that sample on
  function void host_correct(int c, int unsigned amount);
    host_pending[c] = 1;
    host_amount[c]  = amount;
  endfunction

  function void correct(int c, int unsigned amount);
    if (setup.comp[c].sec_len >= 2) sec_index[c] = (sec_index[c] + amount) % setup.comp[c].sec_len;
    sec_sync[c] = 1;
  endfunction

  function void process(longint n, logic signed [3:0] in_i[LgnNumBands],
                        logic signed [3:0] in_q[LgnNumBands]);
    longint offset[5];
    longint wiped_i, wiped_q;
    longint f, sum, fc, next_g, e_now, e_next, period;
    logic signed [127:0] product;
    int k, r;
    bit ok;
    int prompt_chip;

    if (armed && longint'(setup.start_index) == n) begin_run();
    if (!running) return;
    if (pending != null && longint'(pending.update.apply_index) <= n) apply_update();
    processed++;
    if (capture_next) begin
      captured = new();
      captured.running = 1;
      captured.index = n;
      captured.epoch = capture_epoch;
      captured.freq = total_freq();
      captured.rate = total_rate();
      foreach (sec_index[c]) begin
        captured.sec_index[c] = sec_index[c];
        captured.sec_sync[c] = sec_sync[c];
      end
      capture_next = 0;
      capture_armed = 0;
      answer_handover();
    end
    if (n >= history_from && n <= history_to && (n - history_from) % history_stride == 0) begin
      lgn_chan_state_t state;
      state.index = n;
      state.epoch_ve = epoch_ve;
      state.code_pos = code_pos;
      state.cycles = cycles;
      state.theta = theta;
      state.freq = total_freq();
      state.sec_data = sec_index[0];
      state.sec_pilot = sec_index[1];
      history.push_back(state);
    end

    // wipe-off
    k = int'(theta >> 43);
    wiped_i = longint'(in_i[setup.band]) * cos_table[k] + longint'(in_q[setup.band]) * sin_table[k];
    wiped_q = longint'(in_q[setup.band]) * cos_table[k] - longint'(in_i[setup.band]) * sin_table[k];

    // taps
    offset[0] = 0;
    offset[1] = setup.very_early - setup.early;
    offset[2] = setup.very_early;
    offset[3] = setup.very_early + setup.early;
    offset[4] = 2 * setup.very_early;
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < 5; t++) begin
        ok = 1;
        r  = replica(c, g_now - offset[t], ok);
        if (!ok) defined[c*5+t] = 0;
        acc_i[c*5+t] = saturate(acc_i[c*5+t] + r * wiped_i);
        acc_q[c*5+t] = saturate(acc_q[c*5+t] + r * wiped_q);
      end
    end
    period = 8 * longint'(setup.code_len);
    prompt_chip = int'(floor_mod(floor_div(g_now - setup.very_early, 8), setup.code_len));
    if (prompt_chip < setup.code_len / 2) begin
      for (int c = 0; c < 2; c++) begin
        ok = 1;
        r  = replica(c, g_now - offset[2], ok);
        if (!ok) defined[10+c] = 0;
        acc_i[10+c] = saturate(acc_i[10+c] + r * wiped_i);
        acc_q[10+c] = saturate(acc_q[10+c] + r * wiped_q);
      end
    end

    // carrier NCO
    f = total_freq();
    dump_aid_on = aid_on;
    dump_aid_freq = aid58 >>> 10;
    dump_aid_rate = aid_rate;
    sum = longint'(theta) + f;
    if (sum >= (64'sd1 <<< 48)) begin
      cycles++;
      sum -= (64'sd1 <<< 48);
    end else if (sum < 0) begin
      cycles--;
      sum += (64'sd1 <<< 48);
    end
    theta = longint'(sum);
    freq_loop = sign_extend(freq_loop + rate, 58);
    if (aid_on) aid58 = sign_extend(aid58 + aid_rate, 58);

    // code NCO
    product = 128'(f - if_word[setup.band]) * $signed(128'(setup.code_ratio));
    fc = longint'(code_word) + longint'(product >>> 30);
    code_pos += fc;
    if (code_pos >= (longint'(setup.code_len) << 48)) begin
      code_pos -= (longint'(setup.code_len) << 48);
      epoch_ve++;
    end
    next_g = epoch_ve * period + longint'(code_pos >> 45);

    // epoch boundary
    e_now  = floor_div(g_now - setup.very_early, period);
    e_next = floor_div(next_g - setup.very_early, period);
    if (e_next > e_now) begin
      emit(n, e_now);
      if (capture_armed && n + 1 >= capture_from) begin
        capture_next  = 1;
        capture_epoch = e_now + 1;
      end
    end
    g_now = next_g;
  endfunction

  function void emit(longint n, longint e);
    lgn_dump_exp x;
    x = new();
    x.dump = '0;
    x.dump.chan = chan_t'(chan);
    x.dump.gen = gen;
    x.dump.index = sample_index_t'(n);
    x.dump.epoch = EpochW'(e);
    x.dump.partial = first_dump && first_partial;
    x.dump.data.sec_index = SecIndexW'(sec_index[0]);
    x.dump.data.sec_chip = sec_bits[0][sec_index[0]];
    x.dump.data.sec_sync = sec_sync[0];
    x.dump.pilot.sec_index = SecIndexW'(sec_index[1]);
    x.dump.pilot.sec_chip = sec_bits[1][sec_index[1]];
    x.dump.pilot.sec_sync = sec_sync[1];
    x.dump.aid_on = dump_aid_on;
    x.dump.aid_freq = AidFreqW'(dump_aid_freq);
    x.dump.aid_rate = AidRateW'(dump_aid_rate);
    for (int t = 0; t < NumTaps; t++) begin
      x.dump.acc[t].i = AccW'(acc_i[t]);
      x.dump.acc[t].q = AccW'(acc_q[t]);
    end
    x.defined = x.dump.partial ? '0 : defined;
    expected.push_back(x);
    first_dump = 0;
    foreach (sec_index[c]) begin
      if (setup.comp[c].sec_len >= 2) sec_index[c] = (sec_index[c] + 1) % setup.comp[c].sec_len;
      if (host_pending[c]) begin
        correct(c, host_amount[c]);
        host_pending[c] = 0;
      end
    end
    clear_acc();
  endfunction
endclass
