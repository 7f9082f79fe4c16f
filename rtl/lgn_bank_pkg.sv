// Channel context and pipeline records of the correlator bank
package lgn_bank_pkg;

  import lgn_pkg::*;

  localparam int unsigned ReplicaStoreLen = ReplicaLen - 1;
  localparam int unsigned WordIndexW = ChipW - 5;
  localparam int unsigned StepW = 2;
  localparam int unsigned TapsPerComp = 5;
  localparam int unsigned WipedW = 8;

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

  typedef struct packed {
    logic [SecIndexW-1:0] index;
    logic sync;
  } sec_state_t;

  // Carrier and code NCO state
  typedef struct packed {
    logic [CarrPhaseW-1:0] theta;
    logic [CarrCycleW-1:0] cycles;
    logic signed [CarrFreqW+CarrFreqExtW-1:0] freq;
    logic signed [CarrRateW-1:0] rate;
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
    sec_correction_t data_corr;
    sec_correction_t pilot_corr;
  } pending_update_t;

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
