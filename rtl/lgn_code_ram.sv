// Code RAM, 16,384 words of 32 bits behind one single-port RAM. The bank
// refill ports, the acquisition port and the host window share the port
// round robin, one access per cycle. An access granted in cycle t reaches
// the RAM in t+1 and its read data and response leave registered in t+3.
`include "lgn_assert.svh"

module lgn_code_ram
  import lgn_pkg::*;
#(
    parameter int unsigned NumBanks = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Bank refill ports
    input  logic        [NumBanks-1:0] bank_req_i,
    input  cram_read_t  [NumBanks-1:0] bank_read_i,
    output logic        [NumBanks-1:0] bank_gnt_o,
    output logic        [NumBanks-1:0] bank_rvalid_o,
    output cram_rdata_t                bank_rdata_o,

    // Acquisition replica port, read data on bank_rdata_o
    input  logic       acq_req_i,
    input  cram_read_t acq_read_i,
    output logic       acq_gnt_o,
    output logic       acq_rvalid_o,

    // Host window
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o
);

  localparam int unsigned Depth = 2 ** CramAddrW;
  localparam int unsigned NumPorts = NumBanks + 2;
  localparam int unsigned AcqPort = NumBanks;
  localparam int unsigned HostPort = NumBanks + 1;
  localparam int unsigned PortW = $clog2(NumPorts);

  // Host request decode
  logic host_busy_q, host_new, host_in_window, host_req, host_error;

  assign host_new = reg_req_i.valid && !host_busy_q;
  assign host_in_window = (reg_req_i.addr[RegAddrW-1:CramAddrW+2] == RegionCodeRam[RegAddrW-1:CramAddrW+2])
      && (reg_req_i.addr[1:0] == 2'b00);
  assign host_req = host_new && host_in_window;
  assign host_error = host_new && !host_in_window;

  // Round-robin arbiter
  logic [NumPorts-1:0] req, gnt, req_after;
  logic [PortW-1:0] last_q, winner;
  logic any_req, any_after;

  assign req = {host_req, acq_req_i, bank_req_i};

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      req_after[port] = req[port] && (PortW'(port) > last_q);
    end
    any_req = |req;
    any_after = |req_after;
    winner = '0;
    for (int port = NumPorts - 1; port >= 0; port--) begin
      if (any_after ? req_after[port] : req[port]) winner = PortW'(unsigned'(port));
    end
    gnt = any_req ? (NumPorts'(1) << winner) : '0;
  end

  assign bank_gnt_o = gnt[NumBanks-1:0];
  assign acq_gnt_o  = gnt[AcqPort];

  // Selected access
  logic [CramAddrW-1:0] gnt_addr;
  logic [ CramTagW-1:0] gnt_tag;

  always_comb begin
    gnt_addr = reg_req_i.addr[CramAddrW+1:2];
    gnt_tag  = '0;
    if (winner == PortW'(AcqPort)) begin
      gnt_addr = acq_read_i.addr;
      gnt_tag  = acq_read_i.tag;
    end else if (winner < PortW'(NumBanks)) begin
      gnt_addr = bank_read_i[winner].addr;
      gnt_tag  = bank_read_i[winner].tag;
    end
  end

  // Access stage (t+1), RAM output stage (t+2)
  logic access_valid_q, access_we_q, data_valid_q, data_we_q;
  logic [PortW-1:0] access_port_q, data_port_q;
  logic [CramAddrW-1:0] access_addr_q;
  logic [CramDataW-1:0] access_wdata_q, ram_rdata;
  logic [CramTagW-1:0] access_tag_q, data_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= PortW'(NumPorts - 1);
      host_busy_q <= 1'b0;
      access_valid_q <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      if (any_req) last_q <= winner;
      if (gnt[HostPort] || host_error) host_busy_q <= 1'b1;
      else if (reg_rsp_o.ready) host_busy_q <= 1'b0;
      access_valid_q <= any_req;
      data_valid_q   <= access_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_req) begin
      access_port_q <= winner;
      access_we_q <= gnt[HostPort] && reg_req_i.write;
      access_addr_q <= gnt_addr;
      access_wdata_q <= reg_req_i.wdata;
      access_tag_q <= gnt_tag;
    end
    if (access_valid_q) begin
      data_port_q <= access_port_q;
      data_we_q   <= access_we_q;
      data_tag_q  <= access_tag_q;
    end
  end

  lgn_ram_sp #(
      .Depth(Depth),
      .Width(CramDataW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (access_valid_q),
      .we_i   (access_we_q),
      .addr_i (access_addr_q),
      .wdata_i(access_wdata_q),
      .rdata_o(ram_rdata)
  );

  // Output registers (t+3)
  logic [NumPorts-1:0] rvalid_q;
  reg_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= '0;
      rsp_q <= '0;
    end else begin
      rvalid_q <= '0;
      if (data_valid_q && data_port_q != PortW'(HostPort)) begin
        rvalid_q[data_port_q] <= 1'b1;
      end
      rsp_q <= '0;
      if (data_valid_q && data_port_q == PortW'(HostPort)) begin
        rsp_q.ready <= 1'b1;
        rsp_q.rdata <= data_we_q ? '0 : ram_rdata;
      end else if (host_error) begin
        rsp_q.ready <= 1'b1;
        rsp_q.error <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_q && !data_we_q && data_port_q != PortW'(HostPort)) begin
      bank_rdata_o <= '{data: ram_rdata, tag: data_tag_q};
    end
  end

  assign bank_rvalid_o = rvalid_q[NumBanks-1:0];
  assign acq_rvalid_o  = rvalid_q[AcqPort];
  assign reg_rsp_o     = rsp_q;

  // Assertions
  `LGN_ASSERT(a_gnt_onehot, $onehot0(gnt))
  `LGN_ASSERT(a_gnt_has_req, (gnt & ~req) == '0)
  `LGN_ASSERT(a_rvalid_onehot, $onehot0(rvalid_q))
  `LGN_ASSERT(a_rsp_when_busy, rsp_q.ready |-> host_busy_q)
  `LGN_ASSERT_NEVER(a_host_write_rvalid,
                    data_valid_q && data_we_q && data_port_q != PortW'(HostPort))
  `LGN_ASSERT_KNOWN(a_req_known, {bank_req_i, acq_req_i, reg_req_i.valid})
  `LGN_ASSERT_STABLE(a_acq_hold, acq_req_i, acq_gnt_o, acq_read_i)
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_assert
    `LGN_ASSERT_STABLE(a_bank_hold, bank_req_i[bank], bank_gnt_o[bank], bank_read_i[bank])
  end
  `LGN_COVER(c_all_banks_wait, &bank_req_i)
  `LGN_COVER(c_host_write_granted, gnt[HostPort] && reg_req_i.write)

endmodule
