`include "lgn_assert.svh"

// Stage 2 of a correlator bank pass. With the step count from the NCO it finds whether
// the prompt crosses an epoch boundary, shifts the replica, moves the secondary index and
// forms the context that stage 3 writes back, with the sign of every tap. It also loads
// the measurement shadow of the slot on a measurement sample.
module lgn_bank_stage2
  import lgn_pkg::*;
  import lgn_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Start or stop, which discards the pass of its channel
    input logic             kill_i,
    input logic [SlotW-1:0] kill_slot_i,

    // Stage 2 registers and the channel's context and secondary bits
    input logic            valid_i,
    input logic            meas_i,
    // Each stage reads the fields it needs from whole records
    /* verilator lint_off UNUSEDSIGNAL */
    input stage2_t         s2_i,
    input chan_ctx_t       ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [1:0] sec_bit_i,

    // NCO step of this sample
    input logic [StepW-1:0] steps_i,
    input logic             chip_advance_i,

    // Measurement shadows
    input  logic         [SlotsPerBank-1:0][LockStatusW-1:0] lock_status_i,
    output meas_shadow_t [SlotsPerBank-1:0]                  shadow_o,

    output logic    s3_valid_o,
    output stage3_t s3_o
);

  localparam int unsigned Slots = SlotsPerBank;
  localparam int unsigned NumComps = 2;

  comp_cfg_t [NumComps-1:0] comp_cfg;
  logic crossing;

  assign comp_cfg = {s2_i.cfg.pilot, s2_i.cfg.data};

  // The prompt passes positions P + 1 and P + 2 of this sample's step
  assign crossing = s2_i.active && ((steps_i != '0 && s2_i.cross1) || (steps_i == 2'd2 && s2_i.cross2));

  // Context written back
  chan_ctx_t ctx_next;
  logic [NumComps-1:0] sec_changed;
  logic [NumComps-1:0][SecIndexW-1:0] sec_at_cross, sec_in_epoch;

  always_comb begin
    ctx_next = ctx_i;
    ctx_next.state = ChanRunning;
    if (s2_i.start) ctx_next.start_late = s2_i.start_late;

    if (steps_i == 2'd1) begin
      ctx_next.replica = replica_store_t'({ctx_i.replica[ReplicaStoreLen-2:0], s2_i.live});
    end else if (steps_i == 2'd2) begin
      ctx_next.replica = replica_store_t'({
        ctx_i.replica[ReplicaStoreLen-3:0], s2_i.live, s2_i.ahead
      });
    end

    if (crossing) begin
      ctx_next.epoch   = ctx_i.epoch + 1'b1;
      ctx_next.partial = 1'b0;
    end

    // Both outcomes are formed beside each other, so that the late crossing only selects
    for (int unsigned c = 0; c < NumComps; c++) begin
      logic apply_update_corr;
      apply_update_corr = s2_i.corr_due && s2_i.sec_upd_valid[c];
      sec_at_cross[c] = mod_add(
        s2_i.sec_inc[c],
        apply_update_corr ? s2_i.sec_corr_both[c] : s2_i.sec_corr_host[c],
        comp_cfg[c].sec_len
      );
      sec_in_epoch[c] = mod_add(ctx_i.sec[c].index, apply_update_corr ? s2_i.sec_corr_upd[c] : '0,
                                comp_cfg[c].sec_len);
      if (comp_cfg[c].sec_len > SecLenW'(1'b1)) begin
        ctx_next.sec[c].index = crossing ? sec_at_cross[c] : sec_in_epoch[c];
      end else begin
        ctx_next.sec[c].index = '0;
      end
      ctx_next.sec[c].host_valid  = s2_i.sec_host_valid[c] && !crossing;
      ctx_next.sec[c].host_amount = s2_i.sec_corr_host[c];
      if ((s2_i.sec_host_valid[c] && crossing) || apply_update_corr) ctx_next.sec[c].sync = 1'b1;
      sec_changed[c] = comp_cfg[c].sec_len > SecLenW'(1'b1)
                    && ctx_next.sec[c].index != ctx_i.sec[c].index;
    end
  end

  // Tap signs in dump order
  tap_sign_t [NumTaps-1:0] tap_sign;

  always_comb begin
    for (int unsigned t = 0; t < TapsPerComp; t++) begin
      tap_sign[32'(TapDataVe)+t].on = s2_i.cfg.data.src != SrcOff;
      tap_sign[32'(TapDataVe)+t].negate = s2_i.tap[t].data;
      tap_sign[32'(TapPilotVe)+t].on = s2_i.cfg.pilot.src != SrcOff;
      tap_sign[32'(TapPilotVe)+t].negate = s2_i.tap[t].pilot;
    end
    tap_sign[TapDataHalf].on = s2_i.cfg.data.src != SrcOff && s2_i.tap[2].first_half;
    tap_sign[TapDataHalf].negate = s2_i.tap[2].data;
    tap_sign[TapPilotHalf].on = s2_i.cfg.pilot.src != SrcOff && s2_i.tap[2].first_half;
    tap_sign[TapPilotHalf].negate = s2_i.tap[2].pilot;
  end

  // Measurement shadows take the state used for this sample. Every slot is latched,
  // so an idle channel or one whose pass a command discarded shows as not running.
  meas_shadow_t [Slots-1:0] shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else if (meas_i) begin
      shadow_q[s2_i.slot].running <= valid_i && s2_i.active;
      shadow_q[s2_i.slot].gen <= ctx_i.gen;
      shadow_q[s2_i.slot].very_early_spacing <= s2_i.cfg.very_early_spacing;
      shadow_q[s2_i.slot].epoch <= ctx_i.nco.ve_epoch;
      shadow_q[s2_i.slot].chip <= ctx_i.nco.chip;
      shadow_q[s2_i.slot].code_frac <= ctx_i.nco.phi;
      shadow_q[s2_i.slot].carr_cycles <= ctx_i.nco.cycles;
      shadow_q[s2_i.slot].carr_phase <= ctx_i.nco.theta;
      shadow_q[s2_i.slot].carr_freq <= $signed(ctx_i.nco.freq[FreqExtW-1:CarrFreqExtW]);
      shadow_q[s2_i.slot].lock_status <= lock_status_i[s2_i.slot];
    end
  end

  assign shadow_o = shadow_q;

  // Stage 3 registers
  logic s3_valid_q;
  stage3_t s3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= valid_i && !(kill_i && kill_slot_i == s2_i.slot);
    end
  end

  always_ff @(posedge clk_i) begin
    s3_q.slot <= s2_i.slot;
    s3_q.index <= s2_i.index;
    s3_q.active <= s2_i.active;
    s3_q.epoch_cross <= crossing;
    s3_q.advance <= chip_advance_i;
    s3_q.start <= s2_i.start;
    s3_q.start_late <= s2_i.start_late;
    s3_q.due <= s2_i.due;
    s3_q.update_late <= s2_i.update_late;
    s3_q.update_drop <= s2_i.update_drop;
    s3_q.capture <= s2_i.capture;
    s3_q.next_index <= s2_i.next_index;
    s3_q.aid_on <= ctx_i.nco.aid_on;
    s3_q.aid_freq <= $signed(ctx_i.nco.aid_freq[CarrFreqExtW+:AidFreqW]);
    s3_q.aid_rate <= ctx_i.nco.aid_rate;
    s3_q.ctx_next <= ctx_next;
    s3_q.epoch <= ctx_i.epoch;
    s3_q.partial <= ctx_i.partial;
    s3_q.record_en <= s2_i.cfg.dump_record_en;
    s3_q.gen <= ctx_i.gen;
    for (int unsigned c = 0; c < NumComps; c++) begin
      s3_q.sec_dump[c].sec_index <= ctx_i.sec[c].index;
      s3_q.sec_on[c] <= comp_cfg[c].sec_len > SecLenW'(1'b1);
      s3_q.sec_dump[c].sec_chip <= sec_bit_i[c] && comp_cfg[c].sec_len > SecLenW'(1'b1);
      s3_q.sec_dump[c].sec_sync <= ctx_i.sec[c].sync;
      s3_q.code_next[c] <= s2_i.code_next[c];
      s3_q.refill[c] <= chip_advance_i && s2_i.word_advance[c];
    end
    s3_q.sec_changed <= sec_changed;
    s3_q.tap_sign <= tap_sign;
    s3_q.wiped_i <= s2_i.wiped_i;
    s3_q.wiped_q <= s2_i.wiped_q;
  end

  assign s3_valid_o = s3_valid_q;
  assign s3_o = s3_q;

  // Checks
  `LGN_ASSERT(StepsBoundA, valid_i && s2_i.active |-> steps_i <= 2'd2)

endmodule
