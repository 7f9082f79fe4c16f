// Random numbers and spreading codes for the testbench models

// xorshift64, so that both simulators draw the same stimulus from one seed
class lgn_rng;
  longint unsigned state;
  bit have_spare;
  real spare;

  function new(longint unsigned seed = 64'h9E37_79B9_7F4A_7C15);
    state = (seed == 0) ? 64'd1 : seed;
    have_spare = 0;
  endfunction

  function longint unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function real uniform();
    return real'(next() >> 11) / 9007199254740992.0;
  endfunction

  function int range(int low, int high);
    longint unsigned span;
    span = longint'(high) - longint'(low) + 1;
    return low + int'(next() % span);
  endfunction

  function bit coin(real probability);
    return uniform() < probability;
  endfunction

  // Box-Muller, one spare kept
  function real gauss();
    real u1, u2, radius;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    do u1 = uniform(); while (u1 <= 1.0e-300);
    u2 = uniform();
    radius = $sqrt(-2.0 * $ln(u1));
    spare = radius * $sin(2.0 * LgnPi * u2);
    have_spare = 1;
    return radius * $cos(2.0 * LgnPi * u2);
  endfunction
endclass

// Register pair code generator as the channel registers define it
class lgn_lfsr_code_cfg;
  int unsigned taps_a, taps_b;
  int unsigned stages_a, stages_b;
  int unsigned init_a, init_b;
  int unsigned short_len_a;

  function int unsigned mask(int unsigned stages);
    return (32'd1 << stages) - 1;
  endfunction

  function bit out(int unsigned state_a, int unsigned state_b);
    return state_a[stages_a-1] ^ state_b[stages_b-1];
  endfunction

  // Advance by one chip
  function void step(inout int unsigned state_a, inout int unsigned state_b,
                     inout int unsigned count_a);
    if (short_len_a != 0 && count_a == short_len_a - 1) begin
      state_a = init_a;
      count_a = 0;
    end else begin
      state_a = ((state_a << 1) | 32'(^(state_a & taps_a))) & mask(stages_a);
      count_a = count_a + 1;
    end
    state_b = ((state_b << 1) | 32'(^(state_b & taps_b))) & mask(stages_b);
  endfunction

  // States that a start at chip `chip` must load
  function void state_at(int unsigned chip, output int unsigned state_a,
                         output int unsigned state_b, output int unsigned count_a);
    state_a = init_a;
    state_b = init_b;
    count_a = 0;
    for (int unsigned k = 0; k < chip; k++) step(state_a, state_b, count_a);
  endfunction

  // Chips `first` to `length - 1` of an epoch begun from the given states
  function void chips_from(int unsigned first, int unsigned length, int unsigned state_a,
                           int unsigned state_b, int unsigned count_a, ref bit chips[]);
    chips = new[length];
    foreach (chips[k]) chips[k] = 0;
    for (int unsigned k = first; k < length; k++) begin
      chips[k] = out(state_a, state_b);
      step(state_a, state_b, count_a);
    end
  endfunction

  function void epoch_chips(int unsigned length, ref bit chips[]);
    chips_from(0, length, init_a, init_b, 0, chips);
  endfunction
endclass

// One component of a signal: primary chips, subcarrier and secondary code
class lgn_code;
  string name;
  int unsigned chip_count;
  bit chips[];
  bit boc;
  int unsigned sec_length;
  bit sec[];
  lgn_lfsr_code_cfg lfsr;  // null for a memory code

  function new(string name = "");
    this.name = name;
    sec_length = 0;
    boc = 0;
  endfunction

  // +1 for a zero chip, -1 for a one, with the subcarrier in the second half chip
  function int value(real phase_chips);
    longint chip_abs;
    longint epoch;
    longint sec_chip;
    longint k;
    bit level;
    chip_abs = longint'($floor(phase_chips));
    epoch = chip_abs / longint'(chip_count);
    k = chip_abs % longint'(chip_count);
    level = chips[k];
    if (boc && (phase_chips - $floor(phase_chips)) >= 0.5) level = !level;
    if (sec_length >= 2) begin
      sec_chip = epoch % longint'(sec_length);
      level = level ^ sec[sec_chip];
    end
    return level ? -1 : 1;
  endfunction

  function void set_secondary(int unsigned length_bits, bit [31:0] pattern);
    sec_length = length_bits;
    sec = new[length_bits];
    // first chip is the most significant of the written pattern
    for (int unsigned j = 0; j < length_bits; j++) sec[j] = pattern[length_bits-1-j];
  endfunction
endclass

// GPS C/A style codes from G1 and a phase-selected G2
class lgn_ca_codes;
  static
  int
  g2_select_a[32] = '{
      2,
      3,
      4,
      5,
      1,
      2,
      1,
      2,
      3,
      2,
      3,
      5,
      6,
      7,
      8,
      9,
      1,
      2,
      3,
      4,
      5,
      6,
      1,
      4,
      5,
      6,
      7,
      8,
      1,
      2,
      3,
      4
  };
  static
  int
  g2_select_b[32] = '{
      6,
      7,
      8,
      9,
      9,
      10,
      8,
      9,
      10,
      3,
      4,
      6,
      7,
      8,
      9,
      10,
      4,
      5,
      6,
      7,
      8,
      9,
      3,
      6,
      7,
      8,
      9,
      10,
      6,
      7,
      8,
      9
  };

  // Stages numbered 1 to 10 as in the usual drawing of the generator
  static function void classic(int prn, int unsigned length, ref bit chips[],
                               ref bit g2_selected[]);
    bit g1[11];
    bit g2[11];
    bit feedback1, feedback2;
    chips = new[length];
    g2_selected = new[length];
    for (int s = 1; s <= 10; s++) begin
      g1[s] = 1;
      g2[s] = 1;
    end
    for (int unsigned k = 0; k < length; k++) begin
      g2_selected[k] = g2[g2_select_a[prn-1]] ^ g2[g2_select_b[prn-1]];
      chips[k] = g1[10] ^ g2_selected[k];
      feedback1 = g1[3] ^ g1[10];
      feedback2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      for (int s = 10; s >= 2; s--) begin
        g1[s] = g1[s-1];
        g2[s] = g2[s-1];
      end
      g1[1] = feedback1;
      g2[1] = feedback2;
    end
  endfunction

  // Register settings for satellite `prn`, INIT_B taken from the selected G2 output
  static function lgn_lfsr_code_cfg lfsr_cfg(int prn);
    lgn_lfsr_code_cfg cfg;
    bit chips[], selected[];
    cfg = new();
    cfg.taps_a = 'h204;
    cfg.taps_b = 'h3A6;
    cfg.stages_a = 10;
    cfg.stages_b = 10;
    cfg.init_a = 'h3FF;
    cfg.short_len_a = 0;
    classic(prn, 10, chips, selected);
    cfg.init_b = 0;
    for (int k = 0; k < 10; k++) cfg.init_b[9-k] = selected[k];
    return cfg;
  endfunction

  // Code truncated to `length` chips, as a channel with a short CODE_LEN generates it
  static function lgn_code make(int prn, int unsigned length);
    lgn_code code;
    bit selected[];
    code = new($sformatf("ca%0d", prn));
    code.chip_count = length;
    classic(prn, length, code.chips, selected);
    code.lfsr = lfsr_cfg(prn);
    return code;
  endfunction
endclass

// L5 style: two 13-stage registers, A cut short at 8190 chips
class lgn_l5_codes;
  static function lgn_lfsr_code_cfg lfsr_cfg(int unsigned init_b, int unsigned short_len);
    lgn_lfsr_code_cfg cfg;
    cfg = new();
    cfg.taps_a = 'h1B00;
    cfg.taps_b = 'h18ED;
    cfg.stages_a = 13;
    cfg.stages_b = 13;
    cfg.init_a = 'h1FFF;
    cfg.init_b = init_b;
    cfg.short_len_a = short_len;
    return cfg;
  endfunction

  static function lgn_code make(string name, int unsigned init_b, int unsigned length,
                                int unsigned short_len);
    lgn_code code;
    code = new(name);
    code.chip_count = length;
    code.lfsr = lfsr_cfg(init_b, short_len);
    code.lfsr.epoch_chips(length, code.chips);
    return code;
  endfunction
endclass

// E1 style memory codes with random chips
class lgn_memory_codes;
  static function lgn_code make(string name, int unsigned length, bit boc, lgn_rng rng);
    lgn_code code;
    code = new(name);
    code.chip_count = length;
    code.boc = boc;
    code.chips = new[length];
    foreach (code.chips[k]) code.chips[k] = rng.coin(0.5);
    code.lfsr = null;
    return code;
  endfunction
endclass
