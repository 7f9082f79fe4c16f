// Properties of lgn_code_ram, for the proof and bound into the testbench
`include "lgn_prop.svh"

module lgn_code_ram_props
  import lgn_pkg::*;
#(
    parameter int unsigned NumBanks = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumBanks-1:0] bank_req_i,
    input logic [NumBanks-1:0] bank_gnt_o,
    input logic [NumBanks-1:0] bank_rvalid_o,
    input logic                acq_req_i,
    input logic                acq_gnt_o,
    input logic                acq_rvalid_o
);

  localparam int unsigned NumReaders = NumBanks + 1;
  // Cycles a read port can wait, while every other port, the host's included,
  // goes ahead of it once
  localparam int unsigned MaxWait = NumBanks + 1;
  localparam int unsigned WaitW = $clog2(MaxWait + 2);
  localparam int unsigned ReadCycles = 3;

  logic [NumReaders-1:0] req, gnt, rvalid;
  assign req = {acq_req_i, bank_req_i};
  assign gnt = {acq_gnt_o, bank_gnt_o};
  assign rvalid = {acq_rvalid_o, bank_rvalid_o};

  // Waiting time of every read port, and its grants on their way to the read data
  logic [NumReaders-1:0][WaitW-1:0] wait_q;
  logic [ReadCycles-1:0][NumReaders-1:0] granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      granted_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumReaders; port++) begin
        if (!req[port] || gnt[port]) wait_q[port] <= '0;
        else if (wait_q[port] <= WaitW'(MaxWait)) wait_q[port] <= wait_q[port] + 1'b1;
      end
      granted_q <= {granted_q[ReadCycles-2:0], gnt};
    end
  end

  `LGN_PROP(p_grant_onehot, (gnt & (gnt - 1'b1)) == '0)
  `LGN_PROP(p_grant_asked, (gnt & ~req) == '0)
  `LGN_PROP(p_read_data, rvalid == granted_q[ReadCycles-1])
  for (genvar port = 0; port < NumReaders; port++) begin : g_wait
    `LGN_PROP(p_wait, wait_q[port] <= WaitW'(MaxWait))
  end

endmodule

`ifndef FORMAL
bind lgn_code_ram lgn_code_ram_props #(
    .NumBanks(NumBanks)
) u_code_ram_props (.*);
`endif
