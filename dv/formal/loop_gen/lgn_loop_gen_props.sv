// Generation properties of lgn_loop_engine, for the proof and bound into the testbench
`include "lgn_prop.svh"

module lgn_loop_gen_props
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

    input gen_t [NumChannels-1:0] gen_o,
    input logic [NumChannels-1:0] running_o,

    input logic                    pend_req_o,
    input logic        [AddrW-1:0] pend_chan_o,
    input pending_set_t            pend_rdata_i,
    input logic                    decision_valid_o,
    input logic        [AddrW-1:0] decision_chan_o,
    input logic                    decision_take_o,

    // Writes of the two context RAMs, with the item that the sums write back
    input logic             sum_row_we_i,
    input logic [AddrW-1:0] sum_row_chan_i,
    input gen_t             sum_row_gen_i,
    input logic             est_row_we_i,
    input logic [AddrW-1:0] est_row_chan_i,
    input gen_t             est_row_gen_i,

    // Pending starts of the estimator rows and the head row in wait
    input logic [NumChannels-1:0] init_pending_i,
    input logic                   init_head_valid_i,
    input chan_t                  init_head_chan_i,
    input gen_t                   init_head_gen_i,

    input logic          update_valid_o,
    input nco_update_t   update_o,
    input logic          itv_valid_o,
    input interval_obs_t itv_obs_o,
    input logic          epoch_valid_o,
    input epoch_obs_t    epoch_obs_o,

    input logic             step_take_o,
    input logic [AddrW-1:0] step_chan_o
);

  // Current generation of every channel, from its last start or stop
  gen_t [NumChannels-1:0] gen_q;
  logic [NumChannels-1:0] running_q;
  logic cmd_end;

  assign cmd_end = cmd_valid_i && 32'(cmd_i.chan) < NumChannels &&
      (cmd_i.op == CmdStart || cmd_i.op == CmdStop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      running_q <= '0;
    end else if (cmd_end) begin
      gen_q[cmd_i.chan[AddrW-1:0]] <= cmd_i.gen;
      running_q[cmd_i.chan[AddrW-1:0]] <= (cmd_i.op == CmdStart);
    end
  end

  // The engine's own table follows the commands. The proof takes this as
  // its induction invariant, since every output is checked against it.
  `LGN_PROP(p_table, gen_o == gen_q && running_o == running_q)

  // Updates and observations leave for running channels of their own
  // generation only, and never in the cycle of a start or stop of their channel
  `LGN_PROP(p_update_chan, !update_valid_o || 32'(update_o.chan) < NumChannels)
  `LGN_PROP(p_update_gen, !update_valid_o || (running_q[update_o.chan[AddrW-1:0]] &&
                                              update_o.gen == gen_q[update_o.chan[AddrW-1:0]] &&
                                              !(cmd_end && cmd_i.chan == update_o.chan)))
  `LGN_PROP(p_itv_chan, !itv_valid_o || 32'(itv_obs_o.chan) < NumChannels)
  `LGN_PROP(p_itv_gen, !itv_valid_o || (running_q[itv_obs_o.chan[AddrW-1:0]] &&
                                        itv_obs_o.gen == gen_q[itv_obs_o.chan[AddrW-1:0]] &&
                                        !(cmd_end && cmd_i.chan == itv_obs_o.chan)))
  `LGN_PROP(p_epoch_chan, !epoch_valid_o || 32'(epoch_obs_o.chan) < NumChannels)
  `LGN_PROP(p_epoch_gen, !epoch_valid_o || (running_q[epoch_obs_o.chan[AddrW-1:0]] &&
                                            epoch_obs_o.gen == gen_q[epoch_obs_o.chan[AddrW-1:0]] &&
                                            !(cmd_end && cmd_i.chan == epoch_obs_o.chan)))

  // A row is written back only for the channel's generation. The sums check
  // the item written back against the table of the cycle, and a start in the
  // same cycle writes the row again before its first dump. The estimator
  // checks the generation in the row against the table as the command of the
  // cycle leaves it, start values included.
  logic est_row_ok;

  assign est_row_ok = (cmd_end && cmd_i.chan[AddrW-1:0] == est_row_chan_i) ?
      (cmd_i.op == CmdStart && cmd_i.gen == est_row_gen_i) :
      (running_q[est_row_chan_i] && gen_q[est_row_chan_i] == est_row_gen_i);

  // Induction invariants of the start values: a start is pending only for a
  // running channel, and the head row waits with its channel's generation
  `LGN_PROP(p_init_pending, (init_pending_i & ~running_q) == '0)
  `LGN_PROP(p_init_head, !(init_head_valid_i && init_pending_i[init_head_chan_i[AddrW-1:0]]) ||
                         gen_q[init_head_chan_i[AddrW-1:0]] == init_head_gen_i)

  `LGN_PROP(p_sum_row, !sum_row_we_i || (running_q[sum_row_chan_i] && gen_q[sum_row_chan_i] == sum_row_gen_i))
  `LGN_PROP(p_est_row, !est_row_we_i || est_row_ok)

  // A pending gain set is taken only into its own channel, and only when the
  // generation in its row is the channel's. The row was read two cycles
  // before the decision.
  logic read_q, read_before_q;
  logic [AddrW-1:0] read_chan_q, read_chan_before_q;
  gen_t read_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_before_q <= 1'b0;
      read_chan_q <= '0;
      read_chan_before_q <= '0;
      read_gen_q <= '0;
    end else begin
      read_q <= pend_req_o;
      read_before_q <= read_q;
      read_chan_q <= pend_chan_o;
      read_chan_before_q <= read_chan_q;
      read_gen_q <= pend_rdata_i.gen;
    end
  end

  `LGN_PROP(p_take_gen, !(decision_valid_o && decision_take_o) ||
                        (read_before_q && decision_chan_o == read_chan_before_q &&
                         running_q[decision_chan_o] && read_gen_q == gen_q[decision_chan_o]))

  // A false-lock step is taken only for a channel that runs after the
  // command of the cycle
  logic step_take_ok;

  assign step_take_ok = (cmd_end && cmd_i.chan[AddrW-1:0] == step_chan_o) ? (cmd_i.op == CmdStart) :
      running_q[step_chan_o];

  `LGN_PROP(p_step_take, !step_take_o || step_take_ok)

endmodule

`ifndef FORMAL
bind lgn_loop_engine lgn_loop_gen_props #(
    .NumChannels(NumChannels)
) u_loop_gen_props (
    .*,
    .sum_row_we_i     (u_sum.row_we),
    .sum_row_chan_i   (u_sum.row_addr),
    .sum_row_gen_i    (u_sum.u_fll.item11_q.gen),
    .est_row_we_i     (u_estimator.ram_we),
    .est_row_chan_i   (u_estimator.ram_addr),
    .est_row_gen_i    (u_estimator.ram_wdata.gen),
    .init_pending_i   (u_starts.init_pending_q),
    .init_head_valid_i(u_starts.init_head_valid_q),
    .init_head_chan_i (u_starts.init_head_q.chan),
    .init_head_gen_i  (u_starts.init_head_q.row.gen)
);
`endif
