// Properties of lgn_regs_global, for the proofs and bound into the testbenches
`include "lgn_prop.svh"

module lgn_regs_global_props
  import lgn_pkg::*;
  import lgn_host_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       start_i,
    input logic                       busy_o,
    input logic                       done_o,
    input reg_req_t [NumRegPorts-1:0] unit_req_o,
    input reg_rsp_t [NumRegPorts-1:0] unit_rsp_i
);

  localparam int unsigned WaitW = $clog2(RegAnswerCycles + 2);

  logic [NumRegPorts-1:0] valid, ready;
  always_comb begin
    for (int unsigned port = 0; port < NumRegPorts; port++) begin
      valid[port] = unit_req_o[port].valid;
      ready[port] = unit_rsp_i[port].ready;
    end
  end

  // Cycles that each unit request and the access as a whole have waited
  logic [NumRegPorts-1:0][WaitW-1:0] unit_wait_q;
  logic [WaitW-1:0] wait_q;
  reg_req_t [NumRegPorts-1:0] req_q;
  logic [NumRegPorts-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_wait_q <= '0;
      wait_q <= '0;
      req_q <= '0;
      held_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumRegPorts; port++) begin
        if (!valid[port] || ready[port]) unit_wait_q[port] <= '0;
        else if (unit_wait_q[port] <= WaitW'(RegAnswerCycles)) unit_wait_q[port] <= unit_wait_q[port] + 1'b1;
      end
      if (!busy_o || done_o) wait_q <= '0;
      else if (wait_q <= WaitW'(RegAnswerCycles)) wait_q <= wait_q + 1'b1;
      req_q <= unit_req_o;
      held_q <= valid & ~ready;
    end
  end

  // Every unit answers its own request only, within RegAnswerCycles
  for (genvar port = 0; port < NumRegPorts; port++) begin : g_unit
    `LGN_ASSUME(p_unit_asked, !ready[port] || valid[port])
    `LGN_ASSUME(p_unit_bound, unit_wait_q[port] <= WaitW'(RegAnswerCycles))
    `LGN_PROP(p_request_held, !held_q[port] || unit_req_o[port] == req_q[port])
  end

  // One access at a time, at most one unit asked, and every access answered
  // within RegAnswerCycles
  `LGN_PROP(p_start_idle, !start_i || !busy_o)
  `LGN_PROP(p_one_unit, (valid & (valid - 1'b1)) == '0)
  `LGN_PROP(p_unit_busy, valid == '0 || busy_o)
  `LGN_PROP(p_done_busy, !done_o || busy_o)
  `LGN_PROP(p_answer_bound, wait_q <= WaitW'(RegAnswerCycles))

endmodule

`ifndef FORMAL
bind lgn_regs_global lgn_regs_global_props u_regs_global_props (.*);
`endif
