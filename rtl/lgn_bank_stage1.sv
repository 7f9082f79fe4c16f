`include "lgn_assert.svh"

// Stage 1 of a correlator bank pass. It decides whether the channel starts on this sample
// and whether its pending update is due and matches the channel's aiding state on the
// next sample, runs the two code generators and the replica
// taps at the new chip, wipes the carrier off the sample and forms the sums of the
// secondary index. Everything goes into the stage 2 registers.
module lgn_bank_stage1
  import lgn_pkg::*;
  import lgn_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Start or stop, which discards the pass of its channel
    input logic             kill_i,
    input logic [SlotW-1:0] kill_slot_i,

    // Stage 1 registers and the channel's context, code state and loaded words
    input logic                           valid_i,
    input logic                           meas_i,
    input logic          [SlotW-1:0]      slot_i,
    input chan_cfg_t                      cfg_i,
    input sample_index_t                  index_i,
    input iq4_t                           sample_i,
    // Each stage reads the fields it needs from whole records
    /* verilator lint_off UNUSEDSIGNAL */
    input chan_ctx_t                      ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input code_state_t   [      1:0]      code_i,
    input logic          [      1:0][2:0] have_i,

    // Pending update and host corrections of the channel
    input  logic                  pend_valid_i,
    // The NCO takes the update's frequencies
    /* verilator lint_off UNUSEDSIGNAL */
    input  pending_update_t       pend_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sec_correction_t [1:0] host_corr_i,
    input  logic                  aid_valid_i,
    input  logic                  aid_on_i,
    input  logic                  capture_i,
    output logic                  active_o,
    output logic                  due_o,

    // Chip of the next sample, from the NCO
    input logic [ChipW-1:0] chip_next_i,
    input logic             chip_wrap_i,

    output logic    s2_valid_o,
    output logic    s2_meas_o,
    output stage2_t s2_o
);

  localparam int unsigned NumComps = 2;

  // Start and update decisions
  comp_cfg_t [NumComps-1:0] comp_cfg;
  logic armed, running, ready, start, start_late, active, due, update_late;
  logic aid_on_next, update_match;

  assign comp_cfg = {cfg_i.pilot, cfg_i.data};
  assign armed = ctx_i.state == ChanArmed;
  assign running = ctx_i.state == ChanRunning;

  always_comb begin
    ready = 1'b1;
    for (int unsigned c = 0; c < NumComps; c++) begin
      if (comp_cfg[c].src == SrcMemory && !(have_i[c][FetchCur] && have_i[c][FetchNext])) begin
        ready = 1'b0;
      end
      if (comp_cfg[c].sec_len > SecLenW'(1'b1) && !have_i[c][FetchSec]) begin
        ready = 1'b0;
      end
    end
  end

  assign start = armed && ctx_i.primed && ready && index_i >= ctx_i.start_index;
  assign start_late = index_i != ctx_i.start_index;
  assign active = running || start;
  assign due = pend_valid_i && active && pend_i.pass_index <= index_i;
  assign update_late = pend_i.pass_index != index_i;
  assign active_o = active;
  assign due_o = due;

  // An update computed under the other aiding state is taken, and only its secondary
  // corrections are applied
  assign aid_on_next = aid_valid_i ? aid_on_i : ctx_i.nco.aid_on;
  assign update_match = pend_i.aid_on == aid_on_next;

  // Code generators
  logic [NumComps-1:0] cur_bit, next_bit, word_advance;
  code_state_t [NumComps-1:0] code_next;

  for (genvar c = 0; c < NumComps; c++) begin : g_code
    lgn_code_gen u_code_gen (
        .clk_i,
        .rst_ni,
        .valid_i       (valid_i && active),
        .cfg_i         (comp_cfg[c]),
        .code_len_i    (cfg_i.code_len),
        .state_i       (code_i[c]),
        .chip_i        (ctx_i.nco.chip),
        .chip_next_i   (chip_next_i),
        .chip_wrap_i   (chip_wrap_i),
        .cur_bit_o     (cur_bit[c]),
        .next_bit_o    (next_bit[c]),
        .next_state_o  (code_next[c]),
        .word_advance_o(word_advance[c])
    );
  end

  // Replica entries and taps
  replica_entry_t live_entry, ahead_entry;
  replica_entry_t [TapsPerComp-1:0] tap_entry;
  logic [1:0] cross_epoch;

  lgn_replica u_replica (
      .clk_i,
      .rst_ni,
      .valid_i             (valid_i && active),
      .stored_i            (ctx_i.replica),
      .cur_bit_i           (cur_bit),
      .next_bit_i          (next_bit),
      .boc_i               ({cfg_i.pilot.boc, cfg_i.data.boc}),
      .chip_i              (ctx_i.nco.chip),
      .chip_next_i         (chip_next_i),
      .code_len_i          (cfg_i.code_len),
      .eighth_i            (ctx_i.nco.phi[CodeFracW-1-:3]),
      .early_spacing_i     (cfg_i.early_spacing),
      .very_early_spacing_i(cfg_i.very_early_spacing),
      .live_o              (live_entry),
      .ahead_o             (ahead_entry),
      .tap_o               (tap_entry),
      .cross_epoch_o       (cross_epoch)
  );

  // Wipe-off
  logic signed [3:0] wipe_cos, wipe_sin;
  logic signed [WipedW-1:0] wiped_i, wiped_q;

  lgn_wipe_table u_wipe_table (
      .clk_i,
      .rst_ni,
      .valid_i(valid_i && active),
      .index_i(ctx_i.nco.theta[CarrPhaseW-1-:WipeIndexW]),
      .cos_o  (wipe_cos),
      .sin_o  (wipe_sin)
  );

  assign wiped_i = WipedW'(sample_i.i * wipe_cos) + WipedW'(sample_i.q * wipe_sin);
  assign wiped_q = WipedW'(sample_i.q * wipe_cos) - WipedW'(sample_i.i * wipe_sin);

  // Secondary index: increment and corrections, modulo SEC_LEN. A host correction waits
  // in the context for the next prompt epoch boundary, so that the index never changes
  // within an epoch too late for its secondary bit to be read before the dump. The sums
  // of the corrections are formed here and stage 2 picks one, to keep the update decision
  // off this path.
  logic [NumComps-1:0][SecIndexW-1:0] sec_inc, sec_corr_host, sec_corr_upd, sec_corr_both;
  logic [NumComps-1:0] sec_host_valid, sec_upd_valid;
  sec_correction_t [NumComps-1:0] upd_corr;

  assign upd_corr = {pend_i.pilot_corr, pend_i.data_corr};

  always_comb begin
    for (int unsigned c = 0; c < NumComps; c++) begin
      sec_inc[c] = mod_add(ctx_i.sec[c].index, SecIndexW'(1), comp_cfg[c].sec_len);
      sec_host_valid[c] = host_corr_i[c].valid || ctx_i.sec[c].host_valid;
      if (host_corr_i[c].valid) sec_corr_host[c] = host_corr_i[c].amount;
      else if (ctx_i.sec[c].host_valid) sec_corr_host[c] = ctx_i.sec[c].host_amount;
      else sec_corr_host[c] = '0;
      sec_upd_valid[c] = upd_corr[c].valid;
      sec_corr_upd[c]  = upd_corr[c].valid ? upd_corr[c].amount : '0;
      sec_corr_both[c] = mod_add(sec_corr_host[c], sec_corr_upd[c], comp_cfg[c].sec_len);
    end
  end

  // Stage 2 registers
  logic s2_valid_q, s2_meas_q;
  stage2_t s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_meas_q  <= 1'b0;
    end else begin
      s2_valid_q <= valid_i && !(kill_i && kill_slot_i == slot_i);
      s2_meas_q  <= meas_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_q.slot <= slot_i;
    s2_q.cfg <= cfg_i;
    s2_q.index <= index_i;
    s2_q.active <= active;
    s2_q.start <= start;
    s2_q.start_late <= start_late;
    s2_q.hold <= !active;
    s2_q.due <= due && update_match;
    s2_q.update_late <= update_late;
    s2_q.update_drop <= due && !update_match;
    s2_q.corr_due <= due;
    s2_q.capture <= capture_i;
    s2_q.next_index <= index_i + 1'b1;
    s2_q.live <= live_entry;
    s2_q.ahead <= ahead_entry;
    s2_q.cross1 <= cross_epoch[0];
    s2_q.cross2 <= cross_epoch[1];
    s2_q.tap <= tap_entry;
    s2_q.wiped_i <= wiped_i;
    s2_q.wiped_q <= wiped_q;
    s2_q.code_next <= code_next;
    s2_q.word_advance <= word_advance;
    s2_q.sec_inc <= sec_inc;
    s2_q.sec_corr_host <= sec_corr_host;
    s2_q.sec_corr_upd <= sec_corr_upd;
    s2_q.sec_corr_both <= sec_corr_both;
    s2_q.sec_host_valid <= sec_host_valid;
    s2_q.sec_upd_valid <= sec_upd_valid;
  end

  assign s2_valid_o = s2_valid_q;
  assign s2_meas_o = s2_meas_q;
  assign s2_o = s2_q;

  // Checks
  `LGN_ASSERT_KNOWN(DecisionKnownA, valid_i ? {start, due, active} : '0)

endmodule
