// Generation properties of lgn_gain, bound into the gain testbenches
`include "lgn_prop.svh"

module lgn_gain_gen_props
  import lgn_pkg::*;
  import lgn_track_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      cmd_valid_i,
    input chan_cmd_t cmd_i,

    input logic         result_valid_o,
    input gain_result_t result_o,
    input logic         result_ready_i,

    // The unit's own generation table
    input gen_t [NumChannels-1:0] table_gen_i,
    input logic [NumChannels-1:0] table_active_i
);

  // Generation of every channel from its last start or stop, now and a cycle earlier
  gen_t [NumChannels-1:0] gen_q, gen_before_q;
  logic [NumChannels-1:0] running_q, running_before_q;
  logic ended_cmd;

  assign ended_cmd = cmd_valid_i && 32'(cmd_i.chan) < NumChannels &&
                     (cmd_i.op == CmdStart || cmd_i.op == CmdStop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      running_q <= '0;
    end else if (ended_cmd) begin
      gen_q[cmd_i.chan[AddrW-1:0]] <= cmd_i.gen;
      running_q[cmd_i.chan[AddrW-1:0]] <= (cmd_i.op == CmdStart);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_before_q <= '0;
      running_before_q <= '0;
    end else begin
      gen_before_q <= gen_q;
      running_before_q <= running_q;
    end
  end

  // The result at the output: new in this cycle or still waiting, and whether
  // a start or stop of its channel came in the cycle of its check or later
  logic held_q, ended_q, cmd_prev_q;
  logic [AddrW-1:0] cmd_prev_chan_q;
  logic result_new, ended_now, result_chan_ok;
  logic [AddrW-1:0] result_chan;

  assign result_chan_ok = 32'(result_o.chan) < NumChannels;
  assign result_chan = result_o.chan[AddrW-1:0];
  assign result_new = result_valid_o && !held_q;
  assign ended_now = result_new ? (cmd_prev_q && cmd_prev_chan_q == result_chan) : ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      ended_q <= 1'b0;
      cmd_prev_q <= 1'b0;
      cmd_prev_chan_q <= '0;
    end else begin
      held_q <= result_valid_o && !result_ready_i;
      ended_q <= ended_now || (ended_cmd && cmd_i.chan[AddrW-1:0] == result_chan);
      cmd_prev_q <= ended_cmd;
      cmd_prev_chan_q <= cmd_i.chan[AddrW-1:0];
    end
  end

  // A set is offered only for a running channel of the generation that the
  // unit compared in the cycle before. When it transfers, the generation is
  // still current unless a start or stop has come since that check, and the
  // pending slot then drops it by its generation.
  `LGN_PROP(p_result_chan, !result_valid_o || result_chan_ok)
  `LGN_PROP(p_result_gen, !result_new || !result_chan_ok ||
                          (running_before_q[result_chan] && result_o.gen == gen_before_q[result_chan]))
  `LGN_PROP(p_transfer_gen, !(result_valid_o && result_ready_i) || !result_chan_ok || ended_now ||
                            (running_q[result_chan] && result_o.gen == gen_q[result_chan]))

  // Induction invariants of the proof: the unit's table follows the
  // commands, and a waiting result keeps its generation until a command ends it
  `LGN_PROP(p_table, table_gen_i == gen_q && table_active_i == running_q)
  `LGN_PROP(p_held_gen, !result_valid_o || !result_chan_ok || ended_now ||
                        (running_q[result_chan] && result_o.gen == gen_q[result_chan]))

endmodule

`ifndef FORMAL
bind lgn_gain lgn_gain_gen_props #(
    .NumChannels(NumChannels)
) u_gain_gen_props (
    .*,
    .table_gen_i   (gen_q[NumChannels-1:0]),
    .table_active_i(active_q[NumChannels-1:0])
);
`endif
