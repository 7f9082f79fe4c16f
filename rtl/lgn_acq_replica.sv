// Replica generator of the search, one half chip per cycle from the code
// generator that the correlator banks use. The sequencer saves the position at
// two points of a pass and restores one of them at the end of the pass, so the
// next pass continues without reloading the lanes. Memory codes read one code
// RAM word ahead, and a restore discards reads still in flight by their epoch.
`include "lgn_assert.svh"

module lgn_acq_replica
  import lgn_pkg::*;
  import lgn_bank_pkg::*;
  import lgn_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // The search arithmetic fields are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input search_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        start_i,
    input logic        abort_i,
    output logic       ready_o,

    input  logic step_i,
    input  logic save0_i,
    input  logic save1_i,
    input  logic load0_i,
    input  logic load1_i,
    output logic bit_o,

    output logic        cram_req_o,
    output cram_read_t  cram_read_o,
    input  logic        cram_gnt_i,
    input  logic        cram_rvalid_i,
    input  cram_rdata_t cram_rdata_i
);

  logic memory;
  logic [WordIndexW-1:0] last_word;

  assign memory = cfg_i.code.src == SrcMemory;
  assign last_word = WordIndexW'((cfg_i.code_len - 1'b1) >> 5);

  // Returned words
  /* verilator lint_off UNUSEDSIGNAL */
  acq_tag_t ret_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] epoch_q;
  logic ret_match, ret_next, ret_cur;

  assign ret_tag = acq_tag_t'(cram_rdata_i.tag);
  assign ret_match = cram_rvalid_i && ret_tag.epoch == epoch_q;
  assign ret_next = ret_match && ret_tag.kind == WordNext;
  assign ret_cur = ret_match && ret_tag.kind == WordCur;

  // Code generator
  replica_state_t state_q, stepped, saved;
  logic [ChipW-1:0] chip_next;
  logic chip_wrap, cur_bit, unused_next_bit, word_advance;
  code_state_t gen_next;
  logic running_q;

  assign chip_wrap = state_q.chip == cfg_i.code_len - 1'b1;
  assign chip_next = chip_wrap ? '0 : state_q.chip + 1'b1;

  lgn_code_gen u_code_gen (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (step_i),
      .cfg_i         (cfg_i.code),
      .code_len_i    (cfg_i.code_len),
      .state_i       (state_q.code),
      .chip_i        (state_q.chip),
      .chip_next_i   (chip_next),
      .chip_wrap_i   (chip_wrap),
      .cur_bit_o     (cur_bit),
      .next_bit_o    (unused_next_bit),
      .next_state_o  (gen_next),
      .word_advance_o(word_advance)
  );

  assign bit_o = cur_bit ^ (cfg_i.code.boc & state_q.half);

  // One step, with a returned next word merged in
  logic refill;

  assign refill = step_i && state_q.half && word_advance && memory;

  always_comb begin
    stepped = state_q;
    if (step_i) begin
      if (state_q.half) begin
        stepped.code = gen_next;
        stepped.chip = chip_next;
        stepped.half = 1'b0;
      end else begin
        stepped.half = 1'b1;
      end
    end
    if (ret_next) stepped.code.next = cram_rdata_i.data;
    saved = state_q;
    if (ret_next) saved.code.next = cram_rdata_i.data;
  end

  // Start-up reads and their bookkeeping
  logic fetch_cur_q, fetch_next_q, wait_cur_q, wait_next_q, pending_q;
  replica_state_t bm0_q, bm1_q;
  logic bm0_wait_q, bm1_wait_q;
  logic new_epoch, issue_ok;

  assign new_epoch = start_i || abort_i || load0_i || load1_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      running_q <= 1'b0;
      fetch_cur_q <= 1'b0;
      fetch_next_q <= 1'b0;
      wait_cur_q <= 1'b0;
      wait_next_q <= 1'b0;
      pending_q <= 1'b0;
      bm0_wait_q <= 1'b0;
      bm1_wait_q <= 1'b0;
      state_q <= '0;
    end else begin
      if (new_epoch) epoch_q <= epoch_q + 1'b1;

      if (start_i) begin
        running_q <= 1'b1;
        state_q <= '0;
        if (memory) begin
          fetch_cur_q <= 1'b1;
          fetch_next_q <= 1'b1;
          wait_cur_q <= 1'b1;
          wait_next_q <= 1'b1;
          state_q.code.count <= (last_word == '0) ? '0 : ChipW'(1);
        end else begin
          state_q.code.cur <= {cfg_i.code.lfsr.init_a, cfg_i.code.lfsr.init_b};
        end
        pending_q <= 1'b0;
        bm0_wait_q <= 1'b0;
        bm1_wait_q <= 1'b0;
      end else if (abort_i) begin
        running_q <= 1'b0;
        fetch_cur_q <= 1'b0;
        fetch_next_q <= 1'b0;
        wait_cur_q <= 1'b0;
        wait_next_q <= 1'b0;
        pending_q <= 1'b0;
        bm0_wait_q <= 1'b0;
        bm1_wait_q <= 1'b0;
      end else if (load0_i || load1_i) begin
        state_q <= load0_i ? bm0_q : bm1_q;
        pending_q <= 1'b0;
      end else begin
        state_q <= stepped;
        if (ret_cur) begin
          state_q.code.cur <= cram_rdata_i.data;
          wait_cur_q <= 1'b0;
        end
        if (ret_next) begin
          wait_next_q <= 1'b0;
          pending_q <= 1'b0;
          if (bm0_wait_q) bm0_wait_q <= 1'b0;
          if (bm1_wait_q) bm1_wait_q <= 1'b0;
        end
        if (refill) pending_q <= 1'b1;
        if (fetch_cur_q && issue_ok) fetch_cur_q <= 1'b0;
        else if (fetch_next_q && issue_ok) fetch_next_q <= 1'b0;
        if (save0_i) bm0_wait_q <= pending_q && !ret_next;
        if (save1_i) bm1_wait_q <= pending_q && !ret_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (save0_i) bm0_q <= saved;
    else if (ret_next && bm0_wait_q) bm0_q.code.next <= cram_rdata_i.data;
    if (save1_i) bm1_q <= saved;
    else if (ret_next && bm1_wait_q) bm1_q.code.next <= cram_rdata_i.data;
  end

  assign ready_o = running_q && !wait_cur_q && !wait_next_q;

  // Code RAM requests: the port register and one waiting request behind it
  logic req_q, want_q, new_req;
  cram_read_t read_q, want_read_q, new_read;
  acq_tag_t new_tag;

  always_comb begin
    new_req = 1'b0;
    new_tag = '{spare: '0, kind: WordNext, epoch: epoch_q};
    new_read.addr = cfg_i.code.mem_base;
    if (fetch_cur_q) begin
      new_req = 1'b1;
      new_tag.kind = WordCur;
    end else if (fetch_next_q) begin
      new_req = 1'b1;
      new_read.addr = cfg_i.code.mem_base + ((last_word == '0) ? '0 : CramAddrW'(1));
    end else if (refill) begin
      new_req = 1'b1;
      new_read.addr = cfg_i.code.mem_base + CramAddrW'(gen_next.count[WordIndexW-1:0]);
    end
    new_read.tag = CramTagW'(new_tag);
  end

  assign issue_ok = !want_q && !new_epoch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
      want_q <= 1'b0;
      read_q <= '0;
      want_read_q <= '0;
    end else begin
      if (cram_gnt_i) req_q <= 1'b0;
      if (new_epoch) begin
        want_q <= 1'b0;
      end else if (new_req && issue_ok) begin
        if (!req_q || cram_gnt_i) begin
          req_q  <= 1'b1;
          read_q <= new_read;
        end else begin
          want_q <= 1'b1;
          want_read_q <= new_read;
        end
      end else if (want_q && (!req_q || cram_gnt_i)) begin
        req_q  <= 1'b1;
        read_q <= want_read_q;
        want_q <= 1'b0;
      end
    end
  end

  assign cram_req_o  = req_q;
  assign cram_read_o = read_q;

  // Assertions
  `LGN_ASSERT_NEVER(a_refill_queue_full, refill && want_q && !new_epoch)
  `LGN_ASSERT_NEVER(a_word_late, refill && pending_q)
  `LGN_ASSERT_NEVER(a_return_on_advance, ret_next && refill)
  `LGN_ASSERT_NEVER(a_restore_incomplete, (load0_i && bm0_wait_q) || (load1_i && bm1_wait_q))
  `LGN_ASSERT_NEVER(a_step_before_ready, step_i && !ready_o)
  `LGN_ASSERT_STABLE(a_req_hold, cram_req_o, cram_gnt_i, cram_read_o)
  `LGN_COVER(c_bookmark_wait, save1_i && pending_q)

endmodule
