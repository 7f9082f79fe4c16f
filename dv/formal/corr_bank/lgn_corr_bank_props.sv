// Slot isolation of lgn_corr_bank, for the proof and bound into the testbench
`include "lgn_prop.svh"

// The proof watches one slot of its own choice, the testbench every slot.
// Only the watched slot's entries are compared, which keeps the cone small.
`ifdef FORMAL
`define LGN_BANK_WATCHED 1
`else
`define LGN_BANK_WATCHED SlotsPerBank
`endif

// Watched slot, and a flag that is set from the second cycle out of reset
module lgn_bank_watch
  import lgn_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    output logic [SlotW-1:0] watch_o,
    output logic             seen_o
);

`ifdef FORMAL
  // A register that never loads keeps its free initial value, which the proof
  // takes as the slot. The read frontend drops the anyconst attribute.
  logic [SlotW-1:0] watch_q;
  always_ff @(posedge clk_i) watch_q <= watch_q;
  assign watch_o = watch_q;
`else
  assign watch_o = SlotW'(Index);
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_o <= 1'b0;
    end else begin
      seen_o <= 1'b1;
    end
  end

endmodule

module lgn_corr_bank_props
  import lgn_pkg::*;
  import lgn_bank_pkg::*;
#(
    parameter int unsigned NumComps = 2,
    parameter int unsigned NumKinds = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             [SlotW-1:0] slot_q,
    input logic             [SlotW-1:0] s1_slot_q,
    input logic                         cmd_valid_q,
    input chan_cmd_t                    cmd_q,
    input logic                         resp_take,
    input cram_tag_t                    resp_tag,
    input logic                         s3_valid,
    input stage3_t                      s3,
    input logic                         step_valid,
    input logic             [SlotW-1:0] step_slot,

    input chan_ctx_t   [SlotsPerBank-1:0]                   ctx_q,
    input logic        [SlotsPerBank-1:0][CodeFreqW-1:0]    code_step_q,
    input code_state_t [SlotsPerBank-1:0][NumComps-1:0]     code_q,
    input logic        [SlotsPerBank-1:0][NumComps-1:0]     sec_bit_q,
    input logic        [SlotsPerBank-1:0][NumComps-1:0][NumKinds-1:0] have_q
);

  // Slot read by stage 0, one to seven cycles back. The write-back lands three
  // cycles after the read and the code frequency seven.
  logic [6:0][SlotW-1:0] read_slot_q;

  always_ff @(posedge clk_i) begin
    read_slot_q[0] <= slot_q;
    for (int unsigned k = 1; k < 7; k++) read_slot_q[k] <= read_slot_q[k-1];
  end

  // The pass and the NCO write back the slot they read. The cut proof takes
  // this as given from the stages and the NCO, which it leaves out.
  `LGN_PROP(p_s1_slot, s1_slot_q == read_slot_q[0])
`ifdef BANK_CUT
  `LGN_ASSUME(p_wb_slot, !s3_valid || s3.slot == read_slot_q[2])
  `LGN_ASSUME(p_step_slot, !step_valid || step_slot == read_slot_q[6])
`else
  `LGN_PROP(p_wb_slot, !s3_valid || s3.slot == read_slot_q[2])
  `LGN_PROP(p_step_slot, !step_valid || step_slot == read_slot_q[6])
`endif

  logic [SlotW-1:0] cmd_slot;
  logic cmd_kill, cmd_start;

  assign cmd_slot = cmd_q.chan[SlotW-1:0];
  assign cmd_start = cmd_valid_q && cmd_q.op == CmdStart;
  assign cmd_kill = cmd_start || (cmd_valid_q && cmd_q.op == CmdStop);

  for (genvar w = 0; w < `LGN_BANK_WATCHED; w++) begin : g_slot
    logic [SlotW-1:0] watch;
    logic seen;

    lgn_bank_watch #(
        .Index(w)
    ) u_watch (
        .clk_i,
        .rst_ni,
        .watch_o(watch),
        .seen_o (seen)
    );

    // Writers allowed in this cycle
    logic wb_hit, step_hit, kill_hit, start_hit, refill_hit;

    assign wb_hit = read_slot_q[2] == watch;
    assign step_hit = read_slot_q[6] == watch;
    assign kill_hit = cmd_kill && cmd_slot == watch;
    assign start_hit = cmd_start && cmd_slot == watch;
    assign refill_hit = resp_take && resp_tag.slot == watch;

    // Watched entries and writers of the cycle before
    chan_ctx_t ctx, ctx_prev_q;
    logic primed_prev_q;
    logic [CodeFreqW-1:0] code_step_prev_q;
    code_state_t [NumComps-1:0] code_prev_q;
    logic [NumComps-1:0] sec_bit_prev_q;
    logic [NumComps-1:0][NumKinds-1:0] have_prev_q;
    logic wb_q, step_q, kill_q, start_q, refill_q;

    // The primed flag has a writer of its own, so it is compared apart
    always_comb begin
      ctx = ctx_q[watch];
      ctx.primed = 1'b0;
    end

    always_ff @(posedge clk_i) begin
      ctx_prev_q <= ctx;
      primed_prev_q <= ctx_q[watch].primed;
      code_step_prev_q <= code_step_q[watch];
      code_prev_q <= code_q[watch];
      sec_bit_prev_q <= sec_bit_q[watch];
      have_prev_q <= have_q[watch];
      wb_q <= wb_hit;
      step_q <= step_hit;
      kill_q <= kill_hit;
      start_q <= start_hit;
      refill_q <= refill_hit;
    end

    // An entry changes only for the pass, command or refill of its own slot
    `LGN_PROP(p_ctx, !seen || ctx === ctx_prev_q || wb_q || kill_q)
    `LGN_PROP(p_primed, !seen || ctx_q[watch].primed === primed_prev_q || step_q || wb_q || kill_q)
    `LGN_PROP(p_code_step, !seen || code_step_q[watch] === code_step_prev_q || step_q)
    `LGN_PROP(p_code, !seen || code_q[watch] === code_prev_q || wb_q || start_q || refill_q)
    `LGN_PROP(p_sec_bit, !seen || sec_bit_q[watch] === sec_bit_prev_q || refill_q)
    `LGN_PROP(p_have, !seen || have_q[watch] === have_prev_q || wb_q || kill_q || refill_q)
  end

endmodule

// Pending updates, host corrections and aiding terms
module lgn_bank_pending_props
  import lgn_pkg::*;
  import lgn_bank_pkg::*;
#(
    parameter int unsigned NumComps = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         update_valid_i,
    input logic             [SlotW-1:0] update_slot,
    input logic                         kill_i,
    input logic                         sec_correct_i,
    input logic                         aid_i,
    input logic             [SlotW-1:0] cmd_slot_i,
    input logic             [SlotW-1:0] slot_i,

    input logic            [SlotsPerBank-1:0]               pend_valid_q,
    input pending_update_t [SlotsPerBank-1:0]               pend_q,
    input sec_correction_t [SlotsPerBank-1:0][NumComps-1:0] host_corr_q,
    input logic            [SlotsPerBank-1:0]               aid_valid_q,
    input aid_terms_t      [SlotsPerBank-1:0]               aid_q
);

  for (genvar w = 0; w < `LGN_BANK_WATCHED; w++) begin : g_slot
    logic [SlotW-1:0] watch;
    logic seen;

    lgn_bank_watch #(
        .Index(w)
    ) u_watch (
        .clk_i,
        .rst_ni,
        .watch_o(watch),
        .seen_o (seen)
    );

    // Writers allowed in this cycle: the stage 1 slot, a command or an update
    logic stage_q, cmd_q, update_q;
    logic pend_valid_prev_q, aid_valid_prev_q;
    pending_update_t pend_prev_q;
    sec_correction_t [NumComps-1:0] host_corr_prev_q;
    aid_terms_t aid_prev_q;

    always_ff @(posedge clk_i) begin
      stage_q <= slot_i == watch;
      cmd_q <= (kill_i || sec_correct_i || aid_i) && cmd_slot_i == watch;
      update_q <= update_valid_i && update_slot == watch;
      pend_valid_prev_q <= pend_valid_q[watch];
      pend_prev_q <= pend_q[watch];
      host_corr_prev_q <= host_corr_q[watch];
      aid_valid_prev_q <= aid_valid_q[watch];
      aid_prev_q <= aid_q[watch];
    end

    `LGN_PROP(p_pend_valid, !seen || pend_valid_q[watch] === pend_valid_prev_q || stage_q || cmd_q || update_q)
    `LGN_PROP(p_pend, !seen || pend_q[watch] === pend_prev_q || update_q)
    `LGN_PROP(p_host_corr, !seen || host_corr_q[watch] === host_corr_prev_q || stage_q || cmd_q)
    `LGN_PROP(p_aid_valid, !seen || aid_valid_q[watch] === aid_valid_prev_q || stage_q || cmd_q)
    `LGN_PROP(p_aid, !seen || aid_q[watch] === aid_prev_q || cmd_q)
  end

endmodule

// Channel configuration
module lgn_bank_cfg_props
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                         select,
    input cfg_req_t                     cfg_req_i,
    input logic             [SlotW-1:0] slot,
    input chan_cfg_t [SlotsPerBank-1:0] cfg_q
);

  for (genvar w = 0; w < `LGN_BANK_WATCHED; w++) begin : g_slot
    logic [SlotW-1:0] watch;
    logic seen;

    lgn_bank_watch #(
        .Index(w)
    ) u_watch (
        .clk_i,
        .rst_ni,
        .watch_o(watch),
        .seen_o (seen)
    );

    logic write_q;
    chan_cfg_t cfg_prev_q;

    always_ff @(posedge clk_i) begin
      write_q <= select && cfg_req_i.write && slot == watch;
      cfg_prev_q <= cfg_q[watch];
    end

    `LGN_PROP(p_cfg, !seen || cfg_q[watch] === cfg_prev_q || write_q)
  end

endmodule

// The proof takes the context and the two stores in tasks of their own
`ifndef BANK_STORES_ONLY
bind lgn_corr_bank lgn_corr_bank_props u_corr_bank_props (.*);
`endif
`ifndef BANK_CONTEXT_ONLY
bind lgn_bank_pending lgn_bank_pending_props u_pending_props (.*);
bind lgn_bank_cfg lgn_bank_cfg_props u_cfg_props (.*);
`endif
