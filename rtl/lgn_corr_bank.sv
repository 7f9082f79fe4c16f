`include "lgn_assert.svh"

// Correlator bank of eight channels. Channel slot s is read from its context when the
// sample bus is in slot s, advanced by one sample in a four-stage pass and written back
// before the slot comes round again, while the NCO takes four more cycles to form the
// code frequency of the next sample. Commands, NCO updates and code RAM responses write
// the context between passes, and a start or stop kills the passes of its channel in
// flight. Aiding commands and NCO updates wait for the channel's next pass, and a
// handover capture answers from the write-back of the last sample of an epoch.
module lgn_corr_bank
  import lgn_pkg::*;
  import lgn_bank_pkg::*;
#(
    parameter int unsigned BankIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input sample_bus_t             bus_i,
    input logic        [SlotW-1:0] slot_i,
    input logic                    slot_valid_i,

    input  cfg_req_t                               cfg_req_i,
    output cfg_rsp_t                               cfg_rsp_o,
    input  logic     [MaxBands-1:0][CarrFreqW-1:0] band_if_i,

    input logic        cmd_valid_i,
    input chan_cmd_t   cmd_i,
    input logic        update_valid_i,
    input nco_update_t update_i,

    input  logic                                             meas_latch_i,
    input  logic         [SlotsPerBank-1:0][LockStatusW-1:0] lock_status_i,
    output meas_shadow_t [SlotsPerBank-1:0]                  shadow_o,
    output chan_status_t [SlotsPerBank-1:0]                  status_o,

    output logic        dump_valid_o,
    output epoch_dump_t dump_o,

    output logic     capture_valid_o,
    output capture_t capture_o,

    output logic        cram_req_o,
    output cram_read_t  cram_read_o,
    input  logic        cram_gnt_i,
    input  logic        cram_rvalid_i,
    input  cram_rdata_t cram_rdata_i,

    output logic update_late_o,
    output logic update_stale_o,
    output logic start_late_o
);

  localparam int unsigned Slots = SlotsPerBank;
  localparam int unsigned NumComps = 2;
  localparam int unsigned NumKinds = 3;
  localparam logic [BankW-1:0] BankId = BankW'(BankIndex);

  typedef logic [NumKinds-1:0] kind_mask_t;

  // Input registers

  sample_bus_t bus_q;
  logic [SlotW-1:0] slot_q;
  logic slot_valid_q, meas_q;
  logic cmd_valid_q, update_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  chan_cmd_t   cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  nco_update_t update_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      cmd_valid_q <= 1'b0;
      update_valid_q <= 1'b0;
    end else begin
      slot_valid_q <= slot_valid_i;
      cmd_valid_q <= cmd_valid_i && cmd_i.chan[ChanW-1:SlotW] == BankId;
      update_valid_q <= update_valid_i && update_i.chan[ChanW-1:SlotW] == BankId;
    end
  end

  always_ff @(posedge clk_i) begin
    bus_q  <= bus_i;
    slot_q <= slot_i;
    meas_q <= meas_latch_i;
    if (cmd_valid_i) cmd_q <= cmd_i;
    if (update_valid_i) update_q <= update_i;
  end

  // Channel configuration, written by channel control while the channel is idle

  chan_cfg_t [Slots-1:0] cfg;

  lgn_bank_cfg #(
      .BankIndex(BankIndex)
  ) u_cfg (
      .clk_i,
      .rst_ni,
      .cfg_req_i,
      .cfg_rsp_o,
      .cfg_o(cfg)
  );

  // Channel context

  chan_ctx_t [Slots-1:0] ctx_q;
  logic [Slots-1:0][CodeFreqW-1:0] code_step_q;
  code_state_t [Slots-1:0][NumComps-1:0] code_q;
  logic [Slots-1:0][NumComps-1:0] sec_bit_q;

  // Code RAM words loaded, per slot, component and kind
  kind_mask_t [Slots-1:0][NumComps-1:0] have_q;

  // Command decode
  logic [SlotW-1:0] cmd_slot;
  logic cmd_start, cmd_stop, cmd_sec, cmd_aid, cmd_capture, kill;

  assign cmd_slot = cmd_q.chan[SlotW-1:0];
  assign cmd_start = cmd_valid_q && cmd_q.op == CmdStart;
  assign cmd_stop = cmd_valid_q && cmd_q.op == CmdStop;
  assign cmd_sec = cmd_valid_q && cmd_q.op == CmdSecCorrect;
  assign cmd_aid = cmd_valid_q && cmd_q.op == CmdAid;
  assign cmd_capture = cmd_valid_q && cmd_q.op == CmdCapture;

  // Armed handover capture
  logic capture_armed_q;
  logic [SlotW-1:0] capture_slot_q;
  gen_t capture_gen_q;
  assign kill = cmd_start || cmd_stop;

  // Stage 0: read the NCO state of the slot on the bus

  // Each stage reads the fields it needs from whole records
  /* verilator lint_off UNUSEDSIGNAL */
  chan_cfg_t s0_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s0_valid;
  iq4_t s0_sample;

  assign s0_cfg = cfg[slot_q];
  assign s0_valid = slot_valid_q && bus_q.valid && ctx_q[slot_q].state != ChanIdle;
  assign s0_sample = bus_q.band[s0_cfg.band[0]];

  logic s1_valid_q, s1_meas_q;
  logic [SlotW-1:0] s1_slot_q;
  chan_cfg_t s1_cfg_q;
  sample_index_t s1_index_q;
  iq4_t s1_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_meas_q  <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid && !(kill && cmd_slot == slot_q);
      s1_meas_q  <= slot_valid_q && bus_q.valid && meas_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_slot_q   <= slot_q;
    s1_cfg_q    <= s0_cfg;
    s1_index_q  <= bus_q.index;
    s1_sample_q <= s0_sample;
  end

  // NCO arithmetic
  logic [ChipW-1:0] chip_next;
  logic chip_wrap;
  logic nco_hold, nco_apply;
  pending_update_t s1_pend, pend_ahead;
  logic s1_aid_valid;
  aid_terms_t s1_aid, aid_ahead;
  logic [StepW-1:0] steps;
  logic chip_advance;
  nco_state_t nco_next;
  logic step_valid;
  logic [SlotW-1:0] step_slot;
  logic [CodeFreqW-1:0] step_value;

  lgn_nco u_nco (
      .clk_i,
      .rst_ni,
      .valid_i       (s0_valid),
      .slot_i        (slot_q),
      .state_i       (ctx_q[slot_q].nco),
      .code_step_i   (code_step_q[slot_q]),
      .code_len_i    (s0_cfg.code_len),
      .ratio_i       (s0_cfg.code_ratio),
      .if_i          ($signed(band_if_i[s0_cfg.band[0]])),
      .kill_i        (kill),
      .kill_slot_i   (cmd_slot),
      .pend_i        (pend_ahead),
      .aid_i         (aid_ahead),
      .aid_valid_i   (s1_aid_valid),
      .chip_next_o   (chip_next),
      .chip_wrap_o   (chip_wrap),
      .hold_i        (nco_hold),
      .apply_i       (nco_apply),
      .steps_o       (steps),
      .chip_advance_o(chip_advance),
      .state_o       (nco_next),
      .step_valid_o  (step_valid),
      .step_slot_o   (step_slot),
      .code_step_o   (step_value)
  );

  // Stage 1: start and update decisions, code bits, taps and wipe-off

  logic s1_active, s1_due;
  logic s1_pend_valid, update_stale;
  sec_correction_t [NumComps-1:0] s1_host_corr;
  chan_state_e [Slots-1:0] chan_state;
  gen_t [Slots-1:0] chan_gen;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      chan_state[s] = ctx_q[s].state;
      chan_gen[s]   = ctx_q[s].gen;
    end
  end

  lgn_bank_pending u_pending (
      .clk_i,
      .rst_ni,
      .update_valid_i   (update_valid_q),
      .update_i         (update_q),
      .kill_i           (kill),
      .stop_i           (cmd_stop),
      .sec_correct_i    (cmd_sec),
      .aid_i            (cmd_aid),
      .cmd_slot_i       (cmd_slot),
      .cmd_gen_i        (cmd_q.gen),
      .cmd_corr_i       ({cmd_q.pilot_corr, cmd_q.data_corr}),
      .cmd_aid_i        (cmd_q.aid),
      .state_i          (chan_state),
      .gen_i            (chan_gen),
      .slot_valid_i     (s1_valid_q),
      .slot_i           (s1_slot_q),
      .take_update_i    (s1_due),
      .take_correction_i(s1_active),
      .pend_valid_o     (s1_pend_valid),
      .pend_o           (s1_pend),
      .host_corr_o      (s1_host_corr),
      .aid_valid_o      (s1_aid_valid),
      .aid_o            (s1_aid),
      .ahead_slot_i     (slot_q),
      .pend_ahead_o     (pend_ahead),
      .aid_ahead_o      (aid_ahead),
      .stale_o          (update_stale)
  );

  logic s2_valid, s2_meas;
  stage2_t s2;

  lgn_bank_stage1 u_stage1 (
      .clk_i,
      .rst_ni,
      .kill_i      (kill),
      .kill_slot_i (cmd_slot),
      .valid_i     (s1_valid_q),
      .meas_i      (s1_meas_q),
      .slot_i      (s1_slot_q),
      .cfg_i       (s1_cfg_q),
      .index_i     (s1_index_q),
      .sample_i    (s1_sample_q),
      .ctx_i       (ctx_q[s1_slot_q]),
      .code_i      (code_q[s1_slot_q]),
      .have_i      (have_q[s1_slot_q]),
      .pend_valid_i(s1_pend_valid),
      .pend_i      (s1_pend),
      .host_corr_i (s1_host_corr),
      .aid_valid_i (s1_aid_valid),
      .aid_on_i    (s1_aid.on),
      .capture_i   (capture_armed_q && capture_slot_q == s1_slot_q),
      .active_o    (s1_active),
      .due_o       (s1_due),
      .chip_next_i (chip_next),
      .chip_wrap_i (chip_wrap),
      .s2_valid_o  (s2_valid),
      .s2_meas_o   (s2_meas),
      .s2_o        (s2)
  );

  // Stage 2: epoch crossing, replica shift, secondary index and tap signs

  logic s3_valid;
  stage3_t s3;

  assign nco_hold  = s2.hold;
  assign nco_apply = s2.due;

  lgn_bank_stage2 u_stage2 (
      .clk_i,
      .rst_ni,
      .kill_i        (kill),
      .kill_slot_i   (cmd_slot),
      .valid_i       (s2_valid),
      .meas_i        (s2_meas),
      .s2_i          (s2),
      .ctx_i         (ctx_q[s2.slot]),
      .sec_bit_i     (sec_bit_q[s2.slot]),
      .steps_i       (steps),
      .chip_advance_i(chip_advance),
      .lock_status_i,
      .shadow_o,
      .s3_valid_o    (s3_valid),
      .s3_o          (s3)
  );

  // Stage 3: write back, accumulate and dump

  logic commit;

  assign commit = s3_valid && s3.active && !(kill && cmd_slot == s3.slot);

  lgn_corr_acc #(
      .BankIndex(BankIndex)
  ) u_acc (
      .clk_i,
      .rst_ni,
      .clear_i     (cmd_start),
      .clear_slot_i(cmd_slot),
      .commit_i    (commit),
      .slot_i      (s3.slot),
      .cross_i     (s3.epoch_cross),
      .tap_sign_i  (s3.tap_sign),
      .wiped_i_i   (s3.wiped_i),
      .wiped_q_i   (s3.wiped_q),
      .gen_i       (s3.gen),
      .index_i     (s3.index),
      .epoch_i     (s3.epoch),
      .partial_i   (s3.partial),
      .record_en_i (s3.record_en),
      .sec_i       (s3.sec_dump),
      .aid_on_i    (s3.aid_on),
      .aid_freq_i  (s3.aid_freq),
      .aid_rate_i  (s3.aid_rate),
      .dump_valid_o,
      .dump_o
  );

  // Context writes: commands, pass write-back, code frequency and priming
  chan_ctx_t start_ctx;
  /* verilator lint_off UNUSEDSIGNAL */
  chan_cfg_t cmd_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  comp_cfg_t [NumComps-1:0] cmd_comp_cfg;
  comp_start_t [NumComps-1:0] cmd_comp;
  logic [ChipW+2:0] start_pos;
  logic [ChipW+2:0] very_early_pos;

  assign cmd_cfg = cfg[cmd_slot];
  assign cmd_comp_cfg = {cmd_cfg.pilot, cmd_cfg.data};
  assign cmd_comp = {cmd_q.pilot, cmd_q.data};
  assign start_pos = {cmd_q.chip, cmd_q.code_frac[CodeFracW-1-:3]};
  assign very_early_pos = (ChipW + 3)'(cmd_cfg.very_early_spacing);

  always_comb begin
    start_ctx = '0;
    start_ctx.state = ChanArmed;
    start_ctx.gen = cmd_q.gen;
    start_ctx.partial = start_pos != very_early_pos;
    start_ctx.start_index = cmd_q.start_index;
    start_ctx.nco.freq = $signed({cmd_q.carr_freq, {CarrFreqExtW{1'b0}}});
    start_ctx.nco.rate = TotalRateW'(cmd_q.carr_rate);
    start_ctx.nco.code_freq = cmd_q.code_freq;
    start_ctx.nco.phi = cmd_q.code_frac;
    start_ctx.nco.chip = cmd_q.chip;
    start_ctx.epoch = (start_pos < very_early_pos) ? '1 : '0;
    start_ctx.replica =
        start_replica(cmd_q.chip, cmd_q.code_frac[CodeFracW-1-:3], cmd_cfg.code_len);
    for (int unsigned c = 0; c < NumComps; c++) begin
      start_ctx.sec[c].index = (cmd_comp_cfg[c].sec_len > SecLenW'(1'b1)) ? cmd_comp[c].sec_index : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        ctx_q[s] <= '0;
        ctx_q[s].state <= ChanIdle;
      end
    end else begin
      if (step_valid) begin
        ctx_q[step_slot].primed <= 1'b1;
      end
      if (commit) begin
        ctx_q[s3.slot] <= s3.ctx_next;
        ctx_q[s3.slot].nco <= nco_next;
      end
      if (cmd_start) begin
        ctx_q[cmd_slot] <= start_ctx;
      end else if (cmd_stop) begin
        ctx_q[cmd_slot].state <= ChanIdle;
        ctx_q[cmd_slot].gen   <= cmd_q.gen;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid) begin
      code_step_q[step_slot] <= step_value;
    end
  end

  // Status from the context, all fields written back on the same edge
  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      status_o[s].state = ctx_q[s].state;
      status_o[s].gen = ctx_q[s].gen;
      status_o[s].start_late = ctx_q[s].start_late;
      status_o[s].aid_on = ctx_q[s].nco.aid_on;
      status_o[s].epoch = ctx_q[s].nco.ve_epoch;
      status_o[s].chip = ctx_q[s].nco.chip;
      status_o[s].code_frac = ctx_q[s].nco.phi;
      status_o[s].carr_cycles = ctx_q[s].nco.cycles;
      status_o[s].carr_phase = ctx_q[s].nco.theta;
      status_o[s].carr_freq = $signed(ctx_q[s].nco.freq[FreqExtW-1:CarrFreqExtW]);
      status_o[s].code_freq = ctx_q[s].nco.code_freq;
      status_o[s].data_sec_index = ctx_q[s].sec[0].index;
      status_o[s].pilot_sec_index = ctx_q[s].sec[1].index;
    end
  end

  // Code RAM requests and responses
  /* verilator lint_off UNUSEDSIGNAL */
  cram_tag_t resp_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic resp_take;
  logic [Slots-1:0][ChipW-1:0] chip_now;
  logic [Slots-1:0][NumComps-1:0][ChipW-1:0] next_index;
  logic [Slots-1:0][NumComps-1:0][SecIndexW-1:0] sec_index_now;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      chip_now[s] = ctx_q[s].nco.chip;
      for (int unsigned c = 0; c < NumComps; c++) begin
        next_index[s][c] = code_q[s][c].count;
        sec_index_now[s][c] = ctx_q[s].sec[c].index;
      end
    end
  end

  lgn_bank_fetch u_fetch (
      .clk_i,
      .rst_ni,
      .cfg_i        (cfg),
      .kill_i       (kill),
      .start_i      (cmd_start),
      .cmd_slot_i   (cmd_slot),
      .commit_i     (commit),
      .commit_slot_i(s3.slot),
      .refill_i     (s3.refill),
      .sec_changed_i(s3.sec_changed),
      .chip_i       (chip_now),
      .next_index_i (next_index),
      .sec_index_i  (sec_index_now),
      .cram_req_o,
      .cram_read_o,
      .cram_gnt_i,
      .cram_rvalid_i,
      .cram_tag_i   (cram_rdata_i.tag),
      .resp_take_o  (resp_take),
      .resp_tag_o   (resp_tag),
      .have_o       (have_q)
  );

  // Code generator state, commands first, then write-back, then code RAM data
  logic [WordIndexW-1:0] start_word, start_next_word;

  assign start_word = WordIndexW'(cmd_q.chip >> 5);
  assign start_next_word = (start_word == WordIndexW'((cmd_cfg.code_len - 1'b1) >> 5)) ? '0
                         : start_word + 1'b1;

  always_ff @(posedge clk_i) begin
    if (resp_take && resp_tag.kind == FetchCur) begin
      code_q[resp_tag.slot][resp_tag.comp].cur <= cram_rdata_i.data;
    end
    if (resp_take && resp_tag.kind == FetchNext) begin
      code_q[resp_tag.slot][resp_tag.comp].next <= cram_rdata_i.data;
    end
    // The next word is written by the code RAM alone, so a refill that lands during
    // the pass is kept
    if (commit && s3.advance) begin
      for (int unsigned c = 0; c < NumComps; c++) begin
        code_q[s3.slot][c].cur   <= s3.code_next[c].cur;
        code_q[s3.slot][c].count <= s3.code_next[c].count;
      end
    end
    if (cmd_start) begin
      for (int unsigned c = 0; c < NumComps; c++) begin
        if (cmd_comp_cfg[c].src == SrcLfsr) begin
          code_q[cmd_slot][c].cur   <= {cmd_comp[c].state_a, cmd_comp[c].state_b};
          code_q[cmd_slot][c].count <= cmd_comp[c].count_a;
        end else begin
          code_q[cmd_slot][c].count <= ChipW'(start_next_word);
        end
      end
    end
  end

  // The secondary bit is taken from the word by the index at the time of the response
  always_ff @(posedge clk_i) begin
    if (resp_take && resp_tag.kind == FetchSec) begin
      sec_bit_q[resp_tag.slot][resp_tag.comp] <=
          cram_rdata_i.data[ctx_q[resp_tag.slot].sec[resp_tag.comp].index[4:0]];
    end
  end

  // Events. An update dropped on arrival and one dropped by a pass can fall in the same
  // cycle, so the second pulse is owed and sent in a later cycle.
  logic update_late_q, update_stale_q, start_late_q;
  logic [1:0] stale_owed_q;
  logic [2:0] stale_total;

  assign stale_total = 3'(stale_owed_q) + 3'(update_stale) + 3'(commit && s3.update_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_late_q  <= 1'b0;
      update_stale_q <= 1'b0;
      stale_owed_q   <= '0;
      start_late_q   <= 1'b0;
    end else begin
      update_late_q  <= commit && s3.due && s3.update_late;
      update_stale_q <= stale_total != '0;
      stale_owed_q   <= (stale_total != '0) ? 2'(stale_total - 1'b1) : '0;
      start_late_q   <= commit && s3.start && s3.start_late;
    end
  end

  // Handover capture: one armed channel at a time. It answers from the write-back of a
  // pass that ends an epoch, or at once when refused or cut by a start or stop.
  logic capture_valid_q;
  capture_t capture_q;
  logic capture_ok, capture_take, capture_cancel;

  assign capture_ok = ctx_q[cmd_slot].state == ChanRunning && ctx_q[cmd_slot].gen == cmd_q.gen;
  assign capture_take = commit && s3.epoch_cross && s3.capture && capture_armed_q;
  assign capture_cancel = kill && capture_armed_q && cmd_slot == capture_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_armed_q <= 1'b0;
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= capture_take || capture_cancel || (cmd_capture && !capture_ok);
      if (capture_take || capture_cancel) capture_armed_q <= 1'b0;
      else if (cmd_capture && capture_ok) capture_armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_capture) begin
      capture_slot_q <= cmd_slot;
      capture_gen_q  <= cmd_q.gen;
    end
    capture_q <= '0;
    if (capture_take) begin
      capture_q.chan <= {BankId, s3.slot};
      capture_q.gen <= s3.gen;
      capture_q.running <= 1'b1;
      capture_q.index <= s3.next_index;
      capture_q.epoch <= s3.ctx_next.epoch;
      capture_q.carr_freq <= $signed(nco_next.freq[FreqExtW-1:CarrFreqExtW]);
      capture_q.carr_rate <= $signed(nco_next.rate[CarrRateW-1:0]);
      capture_q.data_sec_index <= s3.ctx_next.sec[0].index;
      capture_q.data_sec_sync <= s3.ctx_next.sec[0].sync;
      capture_q.pilot_sec_index <= s3.ctx_next.sec[1].index;
      capture_q.pilot_sec_sync <= s3.ctx_next.sec[1].sync;
    end else if (capture_cancel) begin
      capture_q.chan <= {BankId, capture_slot_q};
      capture_q.gen  <= capture_gen_q;
    end else begin
      capture_q.chan <= {BankId, cmd_slot};
      capture_q.gen  <= cmd_q.gen;
    end
  end

  assign capture_valid_o = capture_valid_q;
  assign capture_o = capture_q;

  assign update_late_o = update_late_q;
  assign update_stale_o = update_stale_q;
  assign start_late_o = start_late_q;

  // Checks

  `LGN_ASSERT_KNOWN(SlotKnownA, slot_valid_q ? slot_q : '0)
  `LGN_ASSERT_KNOWN(PassKnownA, {s1_valid_q, s2_valid, s3_valid, commit})
  `LGN_ASSERT_KNOWN(CommandKnownA, {cmd_valid_q, update_valid_q})
  `LGN_ASSERT_KNOWN(StateKnownA, {ctx_q[0].state, ctx_q[1].state, ctx_q[2].state, ctx_q[3].state,
                                  ctx_q[4].state, ctx_q[5].state, ctx_q[6].state, ctx_q[7].state})

  // The write-back slot is the slot read three cycles earlier, the code frequency slot
  // the one read seven cycles earlier
  logic [6:0][SlotW-1:0] read_slot_q;

  always_ff @(posedge clk_i) begin
    read_slot_q[0] <= slot_q;
    for (int unsigned k = 1; k < 7; k++) read_slot_q[k] <= read_slot_q[k-1];
  end

  `LGN_ASSERT(WriteBackSlotA, commit |-> s3.slot == read_slot_q[2])

  // The NCO reads the update and aiding terms a cycle ahead of stage 1
  aid_terms_t aid_ahead_q;
  logic [CarrFreqW+CarrRateW+CodeFreqW-1:0] pend_ahead_q, pend_words;

  assign pend_words = {s1_pend.carr_freq, s1_pend.carr_rate, s1_pend.code_freq};

  always_ff @(posedge clk_i) begin
    aid_ahead_q  <= aid_ahead;
    pend_ahead_q <= {pend_ahead.carr_freq, pend_ahead.carr_rate, pend_ahead.code_freq};
  end

  `LGN_ASSERT(AidRunningA, s1_valid_q && s1_aid_valid |-> s1_active)
  `LGN_ASSERT(AidAheadA, s1_valid_q && s1_aid_valid |-> aid_ahead_q == s1_aid)
  `LGN_ASSERT(UpdateAheadA, s1_valid_q && s1_pend_valid |-> pend_ahead_q == pend_words)
  `LGN_ASSERT(CodeStepSlotA, step_valid |-> step_slot == read_slot_q[6])
  `LGN_ASSERT(RefillInTimeA, commit && s3.refill[0] |-> have_q[s3.slot][0][FetchNext])
  `LGN_ASSERT(RefillInTimePilotA, commit && s3.refill[1] |-> have_q[s3.slot][1][FetchNext])
  // A dump reports the secondary bit fetched for the index it carries
  logic [NumComps-1:0] sec_missing;

  always_comb begin
    for (int unsigned c = 0; c < NumComps; c++) begin
      sec_missing[c] = s3.sec_on[c] && !have_q[s3.slot][c][FetchSec];
    end
  end

  `LGN_ASSERT(SecondaryInTimeA, commit && s3.epoch_cross |-> sec_missing == '0)
  // Carrier continuity. The phase {cycles, theta} of a slot moves only when its pass writes
  // back, and then by exactly the frequency word T >>> 10 that the pass read. Only a start
  // writes it otherwise. T and Rt integrate as T + Rt and Rt, folds of the aiding term
  // included. A move of the aiding term (on to on) steps T, and then the loop terms T - A
  // and Rt - Ra integrate instead. Only an applied update and a start set them anew.
  typedef logic [CarrCycleW+CarrPhaseW-1:0] carr_pos_t;
  typedef logic [FreqExtW-1:0] carr_freq_t;
  typedef logic [TotalRateW-1:0] carr_rate_t;

  // The functions read a few fields of whole states
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic carr_pos_t carr_pos(nco_state_t nco);
    return {nco.cycles, nco.theta};
  endfunction

  function automatic carr_pos_t carr_advance(nco_state_t nco);
    return carr_pos(nco) + carr_pos_t'($signed(nco.freq[FreqExtW-1:CarrFreqExtW]));
  endfunction

  function automatic logic carr_freq_ok(nco_state_t prior, nco_state_t later);
    carr_freq_t freq_prior, freq_later;
    carr_rate_t rate_prior, rate_later;
    freq_prior = $unsigned(prior.freq) + carr_freq_t'(prior.rate);
    freq_later = $unsigned(later.freq);
    rate_prior = $unsigned(prior.rate);
    rate_later = $unsigned(later.rate);
    if (prior.aid_on && later.aid_on) begin
      freq_prior = freq_prior - $unsigned(prior.aid_freq) - carr_freq_t'(prior.aid_rate);
      freq_later = freq_later - $unsigned(later.aid_freq);
      rate_prior = rate_prior - carr_rate_t'(prior.aid_rate);
      rate_later = rate_later - carr_rate_t'(later.aid_rate);
    end
    return freq_later == freq_prior && rate_later == rate_prior;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The checks compare each slot's state with its state and events of the cycle before,
  // kept in registers of their own, from the second cycle after reset on
  logic carr_checks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) carr_checks_q <= 1'b0;
    else carr_checks_q <= 1'b1;
  end

  for (genvar s = 0; s < Slots; s++) begin : g_carrier
    logic start_here, commit_here;
    logic start_prior_q, commit_prior_q, due_prior_q;
    nco_state_t nco_prior_q;
    carr_pos_t pos_expected;

    assign start_here = cmd_start && cmd_slot == SlotW'(unsigned'(s));
    assign commit_here = commit && s3.slot == SlotW'(unsigned'(s));

    always_ff @(posedge clk_i) begin
      start_prior_q <= start_here;
      commit_prior_q <= commit_here;
      due_prior_q <= s3.due;
      nco_prior_q <= ctx_q[s].nco;
    end

    assign pos_expected = start_prior_q ? '0 :
                          commit_prior_q ? carr_advance(nco_prior_q) : carr_pos(nco_prior_q);

    `LGN_ASSERT(CarrPhaseA, carr_checks_q |-> carr_pos(ctx_q[s].nco) == pos_expected)
    `LGN_ASSERT(CarrFreqA, carr_checks_q && commit_prior_q && !due_prior_q |->
                carr_freq_ok(nco_prior_q, ctx_q[s].nco))
    `LGN_ASSERT(CarrFreqHeldA, carr_checks_q && !commit_prior_q && !start_prior_q |->
                {ctx_q[s].nco.freq, ctx_q[s].nco.rate, ctx_q[s].nco.aid_on,
                 ctx_q[s].nco.aid_freq, ctx_q[s].nco.aid_rate} ==
                {nco_prior_q.freq, nco_prior_q.rate, nco_prior_q.aid_on,
                 nco_prior_q.aid_freq, nco_prior_q.aid_rate})
  end

  `LGN_ASSERT_NEVER(StaleOwedA, stale_total > 3'd3)
  `LGN_ASSERT_NEVER(CaptureOutstandingA, cmd_capture && capture_armed_q)
  `LGN_ASSERT_NEVER(CaptureCollisionA, capture_take && capture_cancel)
  `LGN_COVER(DumpC, dump_valid_o)
  `LGN_COVER(TwoStepsC, s2_valid && steps == 2'd2)
  `LGN_COVER(UpdateLateC, update_late_o)
  `LGN_COVER(CaptureC, capture_take)

endmodule
