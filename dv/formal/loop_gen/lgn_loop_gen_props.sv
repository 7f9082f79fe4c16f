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

    input logic          update_valid_o,
    input nco_update_t   update_o,
    input logic          itv_valid_o,
    input interval_obs_t itv_obs_o,
    input logic          epoch_valid_o,
    input epoch_obs_t    epoch_obs_o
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

endmodule

`ifndef FORMAL
bind lgn_loop_engine lgn_loop_gen_props #(
    .NumChannels(NumChannels)
) u_loop_gen_props (.*);
`endif
