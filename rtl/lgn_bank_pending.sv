`include "lgn_assert.svh"

// Pending NCO updates, host secondary corrections and aiding commands of the eight
// channels of a bank. An update is checked against the channel's generation and state
// when it arrives, and a good one replaces the channel's pending update until a pass
// takes it. A host correction and an aiding command wait for the channel's next pass.
module lgn_bank_pending
  import lgn_pkg::*;
  import lgn_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Registered update for this bank
    input logic        update_valid_i,
    input nco_update_t update_i,

    // Registered command for this bank
    input logic                        kill_i,
    input logic                        stop_i,
    input logic                        sec_correct_i,
    input logic                        aid_i,
    input logic            [SlotW-1:0] cmd_slot_i,
    input gen_t                        cmd_gen_i,
    input sec_correction_t [      1:0] cmd_corr_i,
    input aid_terms_t                  cmd_aid_i,

    // Channel state and generation
    input chan_state_e [SlotsPerBank-1:0] state_i,
    input gen_t        [SlotsPerBank-1:0] gen_i,

    // Stage 1 of a pass: read, and clear what the pass takes
    input  logic                        slot_valid_i,
    input  logic            [SlotW-1:0] slot_i,
    input  logic                        take_update_i,
    input  logic                        take_correction_i,
    output logic                        pend_valid_o,
    output pending_update_t             pend_o,
    output sec_correction_t [      1:0] host_corr_o,
    output logic                        aid_valid_o,
    output aid_terms_t                  aid_o,

    // Stage 0 of a pass: the update and aiding terms that stage 1 will see
    input  logic            [SlotW-1:0] ahead_slot_i,
    output pending_update_t             pend_ahead_o,
    output aid_terms_t                  aid_ahead_o,

    output logic stale_o
);

  localparam int unsigned Slots = SlotsPerBank;
  localparam int unsigned NumComps = 2;

  logic [Slots-1:0] pend_valid_q;
  pending_update_t [Slots-1:0] pend_q;
  sec_correction_t [Slots-1:0][NumComps-1:0] host_corr_q;

  // A start or stop in the same cycle decides the state the update is checked against
  logic [SlotW-1:0] update_slot;
  logic update_stale, update_take;

  assign update_slot = update_i.chan[SlotW-1:0];

  always_comb begin
    if (kill_i && cmd_slot_i == update_slot) begin
      update_stale = stop_i || update_i.gen != cmd_gen_i;
    end else begin
      update_stale = state_i[update_slot] == ChanIdle || update_i.gen != gen_i[update_slot];
    end
  end

  assign update_take = update_valid_i && !update_stale;
  assign stale_o = update_valid_i && update_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
    end else begin
      if (slot_valid_i && take_update_i) begin
        pend_valid_q[slot_i] <= 1'b0;
      end
      if (kill_i) begin
        pend_valid_q[cmd_slot_i] <= 1'b0;
      end
      if (update_take) begin
        pend_valid_q[update_slot] <= 1'b1;
      end
    end
  end

  // apply_index - 1 in two halves, the high half decremented beside the low one. An
  // apply index of zero stays zero, so that it is late on any pass.
  localparam int unsigned HalfW = SampleIndexW / 2;

  sample_index_t pass_index;
  logic low_zero, high_zero;

  assign low_zero  = update_i.apply_index[HalfW-1:0] == '0;
  assign high_zero = update_i.apply_index[SampleIndexW-1:HalfW] == '0;

  always_comb begin
    if (low_zero && high_zero) begin
      pass_index = '0;
    end else begin
      pass_index[HalfW-1:0] = update_i.apply_index[HalfW-1:0] - 1'b1;
      pass_index[SampleIndexW-1:HalfW] = update_i.apply_index[SampleIndexW-1:HalfW]
                                       - HalfW'(low_zero);
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_take) begin
      pend_q[update_slot].pass_index <= pass_index;
      pend_q[update_slot].carr_freq  <= update_i.carr_freq;
      pend_q[update_slot].carr_rate  <= update_i.carr_rate;
      pend_q[update_slot].code_freq  <= update_i.code_freq;
      pend_q[update_slot].aid_on     <= update_i.aid_on;
      pend_q[update_slot].data_corr  <= update_i.data_corr;
      pend_q[update_slot].pilot_corr <= update_i.pilot_corr;
    end
  end

  // Host corrections
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_corr_q <= '0;
    end else begin
      if (slot_valid_i && take_correction_i) begin
        host_corr_q[slot_i] <= '0;
      end
      if (kill_i) begin
        host_corr_q[cmd_slot_i] <= '0;
      end else if (sec_correct_i && state_i[cmd_slot_i] != ChanIdle) begin
        for (int unsigned c = 0; c < NumComps; c++) begin
          if (cmd_corr_i[c].valid) begin
            host_corr_q[cmd_slot_i][c] <= cmd_corr_i[c];
          end
        end
      end
    end
  end

  // Aiding commands of the running channel's generation; a later one replaces an earlier
  logic [Slots-1:0] aid_valid_q;
  aid_terms_t [Slots-1:0] aid_q;
  logic aid_take;

  assign aid_take = aid_i && state_i[cmd_slot_i] == ChanRunning && cmd_gen_i == gen_i[cmd_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aid_valid_q <= '0;
    end else begin
      if (slot_valid_i && take_correction_i) begin
        aid_valid_q[slot_i] <= 1'b0;
      end
      if (kill_i) begin
        aid_valid_q[cmd_slot_i] <= 1'b0;
      end else if (aid_take) begin
        aid_valid_q[cmd_slot_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aid_take) aid_q[cmd_slot_i] <= cmd_aid_i;
  end

  assign aid_valid_o = aid_valid_q[slot_i];
  assign aid_o = aid_q[slot_i];

  // A write in this cycle is passed on, so the values match the stage 1 read exactly
  always_comb begin
    pend_ahead_o = pend_q[ahead_slot_i];
    if (update_take && update_slot == ahead_slot_i) begin
      pend_ahead_o.carr_freq = update_i.carr_freq;
      pend_ahead_o.carr_rate = update_i.carr_rate;
      pend_ahead_o.code_freq = update_i.code_freq;
    end
    aid_ahead_o = aid_q[ahead_slot_i];
    if (aid_take && cmd_slot_i == ahead_slot_i) aid_ahead_o = cmd_aid_i;
  end

  assign pend_valid_o = pend_valid_q[slot_i];
  assign pend_o = pend_q[slot_i];
  assign host_corr_o = host_corr_q[slot_i];

  // Checks
  `LGN_ASSERT_KNOWN(UpdateValidKnownA, {update_valid_i, update_take, pend_valid_q})
  `LGN_ASSERT_KNOWN(AidValidKnownA, {aid_take, aid_valid_q})
  `LGN_ASSERT_KNOWN(PendingKnownA, pend_valid_q[slot_i] ? pend_q[slot_i].pass_index : '0)

endmodule
