`include "lgn_assert.svh"

// Code generator of one component at the VE chip, shared by the slots of a bank.
// From the stored state it gives the code bit of the current chip, the bit of the
// chip that follows and the state the component moves to when the VE tap enters
// that chip. LFSR codes step both registers with their reloads, memory codes walk
// the current and next code RAM words.
module lgn_code_gen
  import lgn_pkg::*;
  import lgn_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,

    // The code RAM addresses and the high chip bits are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  comp_cfg_t               cfg_i,
    input  logic        [ChipW-1:0] code_len_i,
    input  code_state_t             state_i,
    input  logic        [ChipW-1:0] chip_i,
    input  logic        [ChipW-1:0] chip_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    chip_wrap_i,
    output logic                    cur_bit_o,
    output logic                    next_bit_o,
    output code_state_t             next_state_o,
    output logic                    word_advance_o
);

  function automatic logic [LfsrW-1:0] stage_mask(logic [LfsrStagesW-1:0] stages);
    logic [LfsrW-1:0] mask;
    for (int unsigned i = 0; i < LfsrW; i++) mask[i] = i < 32'(stages);
    return mask;
  endfunction

  function automatic logic [LfsrW-1:0] lfsr_shift(logic [LfsrW-1:0] value, logic [LfsrW-1:0] taps,
                                                  logic [LfsrStagesW-1:0] stages);
    return {value[LfsrW-2:0], ^(value & taps)} & stage_mask(stages);
  endfunction

  function automatic logic lfsr_bit(logic [LfsrW-1:0] a, logic [LfsrW-1:0] b,
                                    logic [LfsrStagesW-1:0] stages_a,
                                    logic [LfsrStagesW-1:0] stages_b);
    logic [3:0] last_a, last_b;
    last_a = 4'(stages_a - 1'b1);
    last_b = 4'(stages_b - 1'b1);
    return a[last_a] ^ b[last_b];
  endfunction

  // LFSR pair
  logic [LfsrW-1:0] reg_a, reg_b, next_a, next_b;
  logic [ChipW-1:0] next_count;
  logic short_reload;

  assign reg_a = state_i.cur[2*LfsrW-1:LfsrW];
  assign reg_b = state_i.cur[LfsrW-1:0];
  assign short_reload = cfg_i.lfsr.short_len_a != '0
                     && state_i.count == cfg_i.lfsr.short_len_a - 1'b1;

  always_comb begin
    if (chip_wrap_i) begin
      next_a = cfg_i.lfsr.init_a;
      next_b = cfg_i.lfsr.init_b;
      next_count = '0;
    end else begin
      next_b = lfsr_shift(reg_b, cfg_i.lfsr.taps_b, cfg_i.lfsr.stages_b);
      if (short_reload) begin
        next_a = cfg_i.lfsr.init_a;
        next_count = '0;
      end else begin
        next_a = lfsr_shift(reg_a, cfg_i.lfsr.taps_a, cfg_i.lfsr.stages_a);
        next_count = state_i.count + 1'b1;
      end
    end
  end

  // Memory words
  logic [4:0] bit_now, bit_next;
  logic word_change;
  logic [WordIndexW-1:0] last_word, word_after;

  assign bit_now = chip_i[4:0];
  assign bit_next = chip_next_i[4:0];
  assign word_change = bit_next == '0;
  assign last_word = WordIndexW'((code_len_i - 1'b1) >> 5);
  assign word_after = (state_i.count[WordIndexW-1:0] == last_word) ? '0
                    : state_i.count[WordIndexW-1:0] + 1'b1;

  always_comb begin
    cur_bit_o = 1'b0;
    next_bit_o = 1'b0;
    next_state_o = state_i;
    word_advance_o = 1'b0;
    case (cfg_i.src)
      SrcLfsr: begin
        cur_bit_o = lfsr_bit(reg_a, reg_b, cfg_i.lfsr.stages_a, cfg_i.lfsr.stages_b);
        next_bit_o = lfsr_bit(next_a, next_b, cfg_i.lfsr.stages_a, cfg_i.lfsr.stages_b);
        next_state_o.cur = {next_a, next_b};
        next_state_o.count = next_count;
      end
      SrcMemory: begin
        cur_bit_o  = state_i.cur[bit_now];
        next_bit_o = word_change ? state_i.next[0] : state_i.cur[bit_next];
        if (word_change) begin
          next_state_o.cur = state_i.next;
          next_state_o.count = ChipW'(word_after);
          word_advance_o = 1'b1;
        end
      end
      SrcOff:  ;
      default: ;
    endcase
  end

  // Checks
  `LGN_ASSERT(ChipInRangeA, valid_i |-> chip_i < code_len_i)
  `LGN_ASSERT(
      StagesInRangeA,
      valid_i && cfg_i.src == SrcLfsr |-> cfg_i.lfsr.stages_a inside {[1 : LfsrW]} && cfg_i.lfsr.stages_b inside {[1 : LfsrW]})
  `LGN_ASSERT_KNOWN(SourceKnownA, valid_i ? cfg_i.src : SrcOff)

endmodule
