// Record layouts of the measurement unit, written from the interface specification
package meas_tb_pkg;

  import lgn_pkg::*;

  typedef logic [1023:0] rec_t;
  typedef logic [63:0] word_t;

  function automatic rec_t pack_words(word_t words[16]);
    rec_t rec;
    for (int w = 0; w < 16; w++) rec[w*64+:64] = words[w];
    return rec;
  endfunction

  function automatic word_t sext(logic [63:0] value, int width);
    word_t result;
    result = value;
    for (int b = width; b < 64; b++) result[b] = value[width-1];
    return result;
  endfunction

  function automatic rec_t expect_meas(meas_shadow_t shadow, int chan, int spacing,
                                       longint unsigned index);
    word_t words[16];
    foreach (words[w]) words[w] = '0;
    words[0] = 64'h01 | (word_t'(chan) << 8) | (word_t'(shadow.gen) << 16) |
               (word_t'(spacing) << 24) | (word_t'(shadow.lock_status) << 32);
    words[1] = index;
    words[2] = word_t'(shadow.epoch) | (word_t'(shadow.chip) << 16) |
               (word_t'(shadow.code_frac >> 16) << 32);
    words[3] = word_t'(shadow.carr_phase);
    words[4] = sext(word_t'(shadow.carr_cycles), 32);
    words[5] = sext(word_t'(shadow.carr_freq), 48);
    return pack_words(words);
  endfunction

  function automatic rec_t expect_dump(epoch_dump_t dump);
    word_t words[16];
    foreach (words[w]) words[w] = '0;
    words[0] = 64'h02 | (word_t'(dump.chan) << 8) | (word_t'(dump.gen) << 16) |
               (word_t'(dump.partial) << 24) | (word_t'(dump.aid_on) << 25) |
               (word_t'(dump.epoch) << 32);
    words[1] = dump.index;
    words[2] = word_t'(dump.data.sec_index) | (word_t'(dump.data.sec_chip) << 12) |
               (word_t'(dump.data.sec_sync) << 13) | (word_t'(dump.pilot.sec_index) << 16) |
               (word_t'(dump.pilot.sec_chip) << 28) | (word_t'(dump.pilot.sec_sync) << 29) |
               (word_t'(unsigned'(dump.aid_rate)) << 32);
    words[15] = sext(word_t'(unsigned'(dump.aid_freq)), 40);
    for (int tap = 0; tap < 12; tap++) begin
      words[3+tap] = (sext(word_t'(unsigned'(dump.acc[tap].i)), 24) & 64'hFFFF_FFFF) |
          (sext(word_t'(unsigned'(dump.acc[tap].q)), 24) << 32);
    end
    return pack_words(words);
  endfunction

  function automatic meas_shadow_t random_shadow(int running_pct);
    meas_shadow_t shadow;
    shadow.running = ($urandom_range(99) < running_pct);
    shadow.gen = 4'($urandom);
    shadow.very_early_spacing = 5'($urandom_range(16, 1));
    shadow.epoch = 16'($urandom);
    shadow.chip = 14'($urandom_range(16383));
    shadow.code_frac = {16'($urandom), 32'($urandom)};
    shadow.carr_cycles = 32'($urandom);
    shadow.carr_phase = {16'($urandom), 32'($urandom)};
    shadow.carr_freq = {16'($urandom), 32'($urandom)};
    shadow.lock_status = 16'($urandom);
    return shadow;
  endfunction

  function automatic epoch_dump_t random_dump(int chan, longint unsigned index);
    epoch_dump_t dump;
    dump.chan = 6'(chan);
    dump.gen = 4'($urandom);
    dump.index = index;
    dump.epoch = 16'($urandom);
    dump.partial = 1'($urandom);
    dump.data = 12'($urandom);
    dump.pilot = 12'($urandom);
    dump.aid_on = 1'($urandom);
    dump.aid_freq = {8'($urandom), 32'($urandom)};
    dump.aid_rate = 32'($urandom);
    for (int tap = 0; tap < 12; tap++) begin
      dump.acc[tap].i = 24'($urandom);
      dump.acc[tap].q = 24'($urandom);
    end
    return dump;
  endfunction

endpackage
