`include "lgn_assert.svh"

// Code RAM reads of one correlator bank. Every component of every channel asks for its
// current and next primary word at a start, for the word after when it moves onto the
// next word, and for its secondary word when the secondary index changes. Requests are
// served round robin over the 16 components, one outstanding read per component and kind,
// and a read made before a start or stop of its channel is discarded when it returns.
module lgn_bank_fetch
  import lgn_pkg::*;
  import lgn_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input chan_cfg_t [SlotsPerBank-1:0] cfg_i,

    // Start or stop of a channel
    input logic             kill_i,
    input logic             start_i,
    input logic [SlotW-1:0] cmd_slot_i,

    // Write-back of a pass
    input logic             commit_i,
    input logic [SlotW-1:0] commit_slot_i,
    input logic [      1:0] refill_i,
    input logic [      1:0] sec_changed_i,

    // Address sources in the context
    input logic [SlotsPerBank-1:0][ChipW-1:0]                chip_i,
    input logic [SlotsPerBank-1:0][      1:0][    ChipW-1:0] next_index_i,
    input logic [SlotsPerBank-1:0][      1:0][SecIndexW-1:0] sec_index_i,

    // Code RAM port
    output logic                      cram_req_o,
    output cram_read_t                cram_read_o,
    input  logic                      cram_gnt_i,
    input  logic                      cram_rvalid_i,
    input  logic       [CramTagW-1:0] cram_tag_i,

    // Response to be written into the context
    output logic      resp_take_o,
    output cram_tag_t resp_tag_o,

    // Words loaded, per slot, component and kind
    output logic [SlotsPerBank-1:0][1:0][2:0] have_o
);

  localparam int unsigned Slots = SlotsPerBank;
  localparam int unsigned NumComps = 2;
  localparam int unsigned NumKinds = 3;
  localparam int unsigned Sources = Slots * NumComps;
  localparam int unsigned SourceW = $clog2(Sources);

  typedef logic [NumKinds-1:0] kind_mask_t;

  kind_mask_t [Slots-1:0][NumComps-1:0] need_q, busy_q, discard_q, have_q;

  // Responses. The unused kind 3 reads the secondary flag.
  cram_tag_t resp_tag;
  logic [3:0] resp_discard;
  logic resp_take;

  assign resp_tag = cram_tag_t'(cram_tag_i);
  assign resp_discard = {discard_q[resp_tag.slot][resp_tag.comp][FetchSec],
                         discard_q[resp_tag.slot][resp_tag.comp]};
  assign resp_take = cram_rvalid_i && !resp_discard[resp_tag.kind];
  assign resp_take_o = resp_take;
  assign resp_tag_o = resp_tag;

  // Round-robin pick over slot and component, current word first. A picked request
  // waits one cycle in a staging register, where its address is formed, to keep the
  // pick and the address add in separate cycles.
  logic req_q;
  cram_read_t read_q;
  logic [SourceW-1:0] rr_q;
  logic stage_valid_q;
  logic [SlotW-1:0] stage_slot_q;
  logic stage_comp_q;
  fetch_kind_e stage_kind_q;
  logic pick_valid, pick_load, req_load;
  logic [SourceW-1:0] pick_source;
  fetch_kind_e pick_kind;
  logic [SlotW-1:0] pick_slot;
  logic pick_comp;

  always_comb begin
    pick_valid  = 1'b0;
    pick_source = '0;
    pick_kind   = FetchCur;
    for (int unsigned i = Sources; i >= 1; i--) begin
      logic [SourceW-1:0] source;
      kind_mask_t ready;
      source = rr_q + SourceW'(i);
      ready  = need_q[source[SourceW-1:1]][source[0]] & ~busy_q[source[SourceW-1:1]][source[0]];
      if (ready != '0) begin
        pick_valid  = 1'b1;
        pick_source = source;
        pick_kind   = ready[FetchCur] ? FetchCur : ready[FetchNext] ? FetchNext : FetchSec;
      end
    end
  end

  assign pick_slot = pick_source[SourceW-1:1];
  assign pick_comp = pick_source[0];
  assign req_load  = !req_q || cram_gnt_i;
  assign pick_load = pick_valid && (!stage_valid_q || req_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      rr_q <= '0;
    end else begin
      if (!stage_valid_q || req_load) stage_valid_q <= pick_valid;
      if (pick_load) rr_q <= pick_source;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_load) begin
      stage_slot_q <= pick_slot;
      stage_comp_q <= pick_comp;
      stage_kind_q <= pick_kind;
    end
  end

  // Address of the staged request
  /* verilator lint_off UNUSEDSIGNAL */
  comp_cfg_t  stage_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  cram_read_t stage_read;

  assign stage_cfg = stage_comp_q ? cfg_i[stage_slot_q].pilot : cfg_i[stage_slot_q].data;

  always_comb begin
    case (stage_kind_q)
      FetchCur: stage_read.addr = stage_cfg.mem_base + (chip_i[stage_slot_q] >> 5);
      FetchNext: stage_read.addr = stage_cfg.mem_base + next_index_i[stage_slot_q][stage_comp_q];
      FetchSec:
      stage_read.addr = stage_cfg.sec_base
                      + CramAddrW'(sec_index_i[stage_slot_q][stage_comp_q] >> 5);
      default: stage_read.addr = '0;
    endcase
    stage_read.tag = cram_tag_t'{
        spare: '0,
        kind: stage_kind_q,
        comp: stage_comp_q,
        slot: stage_slot_q
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
    end else if (req_load) begin
      req_q <= stage_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load && stage_valid_q) read_q <= stage_read;
  end

  assign cram_req_o  = req_q;
  assign cram_read_o = read_q;

  // Flag updates in order: response, write-back, pick, command
  comp_cfg_t [NumComps-1:0] cmd_comp_cfg;
  kind_mask_t [Slots-1:0][NumComps-1:0] need_d, busy_d, discard_d, have_d;

  assign cmd_comp_cfg = {cfg_i[cmd_slot_i].pilot, cfg_i[cmd_slot_i].data};

  always_comb begin
    need_d = need_q;
    busy_d = busy_q;
    discard_d = discard_q;
    have_d = have_q;

    if (cram_rvalid_i) begin
      busy_d[resp_tag.slot][resp_tag.comp][resp_tag.kind] = 1'b0;
      discard_d[resp_tag.slot][resp_tag.comp][resp_tag.kind] = 1'b0;
      if (resp_take) have_d[resp_tag.slot][resp_tag.comp][resp_tag.kind] = 1'b1;
    end

    // A secondary read in flight for an index that has changed is discarded and read again
    if (commit_i) begin
      for (int unsigned c = 0; c < NumComps; c++) begin
        if (refill_i[c]) begin
          need_d[commit_slot_i][c][FetchNext] = 1'b1;
          have_d[commit_slot_i][c][FetchNext] = 1'b0;
        end
        if (sec_changed_i[c]) begin
          need_d[commit_slot_i][c][FetchSec] = 1'b1;
          have_d[commit_slot_i][c][FetchSec] = 1'b0;
          if (busy_d[commit_slot_i][c][FetchSec]) discard_d[commit_slot_i][c][FetchSec] = 1'b1;
        end
      end
    end

    if (pick_load) begin
      need_d[pick_slot][pick_comp][pick_kind] = 1'b0;
      busy_d[pick_slot][pick_comp][pick_kind] = 1'b1;
    end

    if (kill_i) begin
      for (int unsigned c = 0; c < NumComps; c++) begin
        discard_d[cmd_slot_i][c] = discard_d[cmd_slot_i][c] | busy_d[cmd_slot_i][c];
        have_d[cmd_slot_i][c] = '0;
        need_d[cmd_slot_i][c] = '0;
        if (start_i) begin
          need_d[cmd_slot_i][c][FetchCur]  = cmd_comp_cfg[c].src == SrcMemory;
          need_d[cmd_slot_i][c][FetchNext] = cmd_comp_cfg[c].src == SrcMemory;
          need_d[cmd_slot_i][c][FetchSec]  = cmd_comp_cfg[c].sec_len > SecLenW'(1'b1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q <= '0;
      busy_q <= '0;
      discard_q <= '0;
      have_q <= '0;
    end else begin
      need_q <= need_d;
      busy_q <= busy_d;
      discard_q <= discard_d;
      have_q <= have_d;
    end
  end

  assign have_o = have_q;

  // Checks
  `LGN_ASSERT_KNOWN(RequestKnownA, {cram_req_o, stage_valid_q})
  `LGN_ASSERT_KNOWN(ResponseKnownA, cram_rvalid_i)
  `LGN_ASSERT_STABLE(CramHoldA, cram_req_o, cram_gnt_i, cram_read_o)
  `LGN_ASSERT(ResponseExpectedA,
              cram_rvalid_i |-> busy_q[resp_tag.slot][resp_tag.comp][resp_tag.kind])
  `LGN_ASSERT(ResponseKindA,
              cram_rvalid_i |-> resp_tag.kind != fetch_kind_e'(2'd3) && resp_tag.spare == '0)
  `LGN_ASSERT_NEVER(SourceOutstandingTwiceA, pick_load && busy_q[pick_slot][pick_comp][pick_kind])
  `LGN_ASSERT_NEVER(LoadedWhileNeededA, (have_q & need_q) != '0)

endmodule
