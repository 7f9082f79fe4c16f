`include "lgn_assert.svh"

// Configuration store of the eight channels of a bank. Channel control writes and reads it
// one register word at a time over the configuration port, and it writes a channel only
// while that channel is idle, so no pass of the channel is in flight when its words change.
// A read answers in the next cycle, and a bank answers only for its own channels.
module lgn_bank_cfg
  import lgn_pkg::*;
  import lgn_bank_pkg::*;
#(
    parameter int unsigned BankIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  cfg_req_t cfg_req_i,
    output cfg_rsp_t cfg_rsp_o,

    output chan_cfg_t [SlotsPerBank-1:0] cfg_o
);

  logic select;
  logic [SlotW-1:0] slot;
  chan_cfg_t [SlotsPerBank-1:0] cfg_q;
  cfg_rsp_t rsp_q;

  assign select = cfg_req_i.valid && cfg_req_i.chan[ChanW-1:SlotW] == BankW'(BankIndex);
  assign slot   = cfg_req_i.chan[SlotW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (select && cfg_req_i.write) begin
      cfg_q[slot] <= cfg_word_write(cfg_q[slot], cfg_req_i.word, cfg_req_i.wdata);
    end
  end

  // Banks that do not answer give zero, so the answers can be ORed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.valid <= select && !cfg_req_i.write;
      rsp_q.rdata <= (select && !cfg_req_i.write) ? cfg_word_read(cfg_q[slot], cfg_req_i.word) : '0;
    end
  end

  assign cfg_rsp_o = rsp_q;
  assign cfg_o = cfg_q;

  // Checks
  `LGN_ASSERT_KNOWN(RequestKnownA, cfg_req_i.valid)
  `LGN_ASSERT_NEVER(WordRangeA, select && cfg_req_i.word > CfgWordPilotSec)
  `LGN_ASSERT(ZeroWhenIdleA, !cfg_rsp_o.valid |-> cfg_rsp_o.rdata == '0)

endmodule
