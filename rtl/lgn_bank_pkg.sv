// Channel context and pipeline records of the correlator bank
package lgn_bank_pkg;

  import lgn_pkg::*;

  localparam int unsigned ReplicaStoreLen = ReplicaLen - 1;
  localparam int unsigned WordIndexW = ChipW - 5;
  localparam int unsigned StepW = 2;
  localparam int unsigned TapsPerComp = 5;
  localparam int unsigned WipedW = 8;
  localparam int unsigned FreqExtW = CarrFreqW + CarrFreqExtW;
  localparam int unsigned TotalRateW = CarrRateW + 1;

  // Replica entry at one eighth-chip position behind the VE tap
  typedef struct packed {
    logic data;
    logic pilot;
    logic epoch_start;
    logic first_half;
  } replica_entry_t;

  typedef replica_entry_t [ReplicaStoreLen-1:0] replica_store_t;
  typedef replica_entry_t [ReplicaLen-1:0] replica_tap_t;

  // Sign of a tap's replica on the wiped sample
  typedef struct packed {
    logic on;
    logic negate;
  } tap_sign_t;

  // Code generator state of one component. For an LFSR code cur holds {A, B}
  // and count is A's short-cycle counter. For a memory code cur and next are
  // code RAM words and count holds the word index of next.
  typedef struct packed {
    logic [CramDataW-1:0] cur;
    logic [CramDataW-1:0] next;
    logic [ChipW-1:0] count;
  } code_state_t;

  // A host correction waits here for the next prompt epoch boundary
  typedef struct packed {
    logic [SecIndexW-1:0] index;
    logic sync;
    logic host_valid;
    logic [SecIndexW-1:0] host_amount;
  } sec_state_t;

  // Carrier and code NCO state. The carrier holds the totals of the loop and aiding
  // terms, freq = F + A and rate = R + Ra, beside the aiding terms themselves, so that
  // a pass needs no extra add ahead of the phase.
  typedef struct packed {
    logic [CarrPhaseW-1:0] theta;
    logic [CarrCycleW-1:0] cycles;
    logic signed [FreqExtW-1:0] freq;
    logic signed [TotalRateW-1:0] rate;
    logic aid_on;
    logic signed [FreqExtW-1:0] aid_freq;
    logic signed [AidRateW-1:0] aid_rate;
    logic [CodeFreqW-1:0] code_freq;
    logic [CodeFracW-1:0] phi;
    logic [ChipW-1:0] chip;
    logic [EpochW-1:0] ve_epoch;
  } nco_state_t;

  // Per-channel context written back by the pass
  typedef struct packed {
    chan_state_e state;
    gen_t gen;
    logic start_late;
    logic primed;
    logic partial;
    sample_index_t start_index;
    nco_state_t nco;
    logic [EpochW-1:0] epoch;
    replica_store_t replica;
    sec_state_t [1:0] sec;
  } chan_ctx_t;

  // Code RAM request kinds, carried in the tag
  typedef enum logic [1:0] {
    FetchCur  = 2'd0,
    FetchNext = 2'd1,
    FetchSec  = 2'd2
  } fetch_kind_e;

  typedef struct packed {
    logic [1:0] spare;
    fetch_kind_e kind;
    logic comp;
    logic [SlotW-1:0] slot;
  } cram_tag_t;

  // NCO update fields held per channel until they are applied. The pass of sample
  // pass_index (apply_index - 1) applies the update.
  typedef struct packed {
    sample_index_t pass_index;
    logic signed [CarrFreqW-1:0] carr_freq;
    logic signed [CarrRateW-1:0] carr_rate;
    logic [CodeFreqW-1:0] code_freq;
    logic aid_on;
    sec_correction_t data_corr;
    sec_correction_t pilot_corr;
  } pending_update_t;

  // Pass registers between stages 1 and 2, and between stages 2 and 3. The valid bits
  // are kept apart, because they alone are reset.
  typedef struct packed {
    logic [SlotW-1:0] slot;
    chan_cfg_t cfg;
    sample_index_t index;
    logic active;
    logic start;
    logic start_late;
    logic hold;
    logic due;
    logic update_late;
    logic update_drop;
    logic corr_due;
    logic capture;
    sample_index_t next_index;
    replica_entry_t live;
    replica_entry_t ahead;
    logic cross1;
    logic cross2;
    replica_entry_t [TapsPerComp-1:0] tap;
    logic signed [WipedW-1:0] wiped_i;
    logic signed [WipedW-1:0] wiped_q;
    code_state_t [1:0] code_next;
    logic [1:0] word_advance;
    logic [1:0][SecIndexW-1:0] sec_inc;
    logic [1:0][SecIndexW-1:0] sec_corr_host;
    logic [1:0][SecIndexW-1:0] sec_corr_upd;
    logic [1:0][SecIndexW-1:0] sec_corr_both;
    logic [1:0] sec_host_valid;
    logic [1:0] sec_upd_valid;
  } stage2_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    sample_index_t index;
    logic active;
    logic epoch_cross;
    logic advance;
    logic start;
    logic start_late;
    logic due;
    logic update_late;
    logic update_drop;
    logic capture;
    sample_index_t next_index;
    chan_ctx_t ctx_next;
    logic [EpochW-1:0] epoch;
    logic partial;
    logic record_en;
    logic [1:0] sec_on;
    gen_t gen;
    logic aid_on;
    logic signed [AidFreqW-1:0] aid_freq;
    logic signed [AidRateW-1:0] aid_rate;
    comp_dump_t [1:0] sec_dump;
    logic [1:0] sec_changed;
    code_state_t [1:0] code_next;
    logic [1:0] refill;
    tap_sign_t [NumTaps-1:0] tap_sign;
    logic signed [WipedW-1:0] wiped_i;
    logic signed [WipedW-1:0] wiped_q;
  } stage3_t;

  // Configuration words, in the layout of the channel registers
  localparam int unsigned MinCodeLen = 8;
  localparam int unsigned MaxSpacing = 16;

  function automatic logic spacing_valid(logic [SpacingW-1:0] early,
                                         logic [SpacingW-1:0] very_early);
    return early != '0 && early <= very_early && very_early <= SpacingW'(MaxSpacing);
  endfunction

  function automatic comp_cfg_t comp_word_write(comp_cfg_t comp, int unsigned word,
                                                logic [RegDataW-1:0] data);
    comp_cfg_t next = comp;
    case (word)
      0: begin
        next.src = code_src_e'(data[1:0]);
        next.boc = data[4];
        next.lfsr.stages_a = data[20:16];
        next.lfsr.stages_b = data[28:24];
      end
      1: begin
        next.lfsr.taps_a = data[15:0];
        next.lfsr.taps_b = data[31:16];
      end
      2: begin
        next.lfsr.init_a = data[15:0];
        next.lfsr.init_b = data[31:16];
      end
      3: next.lfsr.short_len_a = data[ChipW-1:0];
      4: next.mem_base = data[CramAddrW-1:0];
      5: begin
        next.sec_base = data[CramAddrW-1:0];
        next.sec_len  = data[16+:SecLenW];
      end
      default: ;
    endcase
    return next;
  endfunction

  function automatic logic [RegDataW-1:0] comp_word_read(comp_cfg_t comp, int unsigned word);
    logic [RegDataW-1:0] data = '0;
    case (word)
      0: begin
        data[1:0]   = comp.src;
        data[4]     = comp.boc;
        data[20:16] = comp.lfsr.stages_a;
        data[28:24] = comp.lfsr.stages_b;
      end
      1: data = {comp.lfsr.taps_b, comp.lfsr.taps_a};
      2: data = {comp.lfsr.init_b, comp.lfsr.init_a};
      3: data[ChipW-1:0] = comp.lfsr.short_len_a;
      4: data[CramAddrW-1:0] = comp.mem_base;
      5: begin
        data[CramAddrW-1:0] = comp.sec_base;
        data[16+:SecLenW]   = comp.sec_len;
      end
      default: ;
    endcase
    return data;
  endfunction

  function automatic chan_cfg_t cfg_word_write(chan_cfg_t cfg, cfg_word_e word,
                                               logic [RegDataW-1:0] data);
    chan_cfg_t next = cfg;
    if (word == CfgWordMain) begin
      next.band = band_e'(data[1:0]);
      next.dump_record_en = data[4];
      next.early_spacing = data[8+:SpacingW];
      next.very_early_spacing = data[16+:SpacingW];
    end else if (word == CfgWordCodeLen) begin
      next.code_len = data[ChipW-1:0];
    end else if (word == CfgWordCodeRatio) begin
      next.code_ratio = data[CodeRatioW-1:0];
    end else if (word >= CfgWordPilotCfg) begin
      next.pilot = comp_word_write(cfg.pilot, 32'(word - CfgWordPilotCfg), data);
    end else if (word >= CfgWordDataCfg && word < CfgWordPilotCfg) begin
      next.data = comp_word_write(cfg.data, 32'(word - CfgWordDataCfg), data);
    end
    return next;
  endfunction

  function automatic logic [RegDataW-1:0] cfg_word_read(chan_cfg_t cfg, cfg_word_e word);
    logic [RegDataW-1:0] data = '0;
    if (word == CfgWordMain) begin
      data[1:0] = cfg.band;
      data[4] = cfg.dump_record_en;
      data[8+:SpacingW] = cfg.early_spacing;
      data[16+:SpacingW] = cfg.very_early_spacing;
    end else if (word == CfgWordCodeLen) begin
      data[ChipW-1:0] = cfg.code_len;
    end else if (word == CfgWordCodeRatio) begin
      data[CodeRatioW-1:0] = cfg.code_ratio;
    end else if (word >= CfgWordPilotCfg) begin
      data = comp_word_read(cfg.pilot, 32'(word - CfgWordPilotCfg));
    end else begin
      data = comp_word_read(cfg.data, 32'(word - CfgWordDataCfg));
    end
    return data;
  endfunction

  // Sum of an index and an amount below SEC_LEN, modulo SEC_LEN
  function automatic logic [SecIndexW-1:0] mod_add(logic [SecIndexW-1:0] a, logic [SecIndexW-1:0] b,
                                                   logic [SecLenW-1:0] len);
    logic [SecLenW:0] sum;
    sum = {2'b0, a} + {2'b0, b};
    if (sum >= {1'b0, len}) sum = sum - {1'b0, len};
    return sum[SecIndexW-1:0];
  endfunction

  // Replica fill behind the start position. Code bits there read as zero, and the
  // epoch and first-half markers are exact so that later epochs are not disturbed.
  function automatic replica_store_t start_replica(
      logic [ChipW-1:0] start_chip, logic [2:0] start_eighth, logic [ChipW-1:0] code_len);
    replica_store_t fill;
    logic [ChipW+2:0] position;
    logic [ChipW-1:0] back, first_half_len;
    position = {start_chip, start_eighth};
    first_half_len = code_len >> 1;
    for (int unsigned k = 1; k <= ReplicaStoreLen; k++) begin
      back = ChipW'((k + 7 - 32'(start_eighth)) >> 3);
      fill[k-1].data = 1'b0;
      fill[k-1].pilot = 1'b0;
      fill[k-1].epoch_start = position == (ChipW + 3)'(k);
      fill[k-1].first_half = start_chip >= back && start_chip - back < first_half_len;
    end
    return fill;
  endfunction

endpackage
