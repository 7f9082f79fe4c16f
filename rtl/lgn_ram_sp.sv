// Single-port RAM wrapper. Arrays of more than 4,096 bits are built from
// ASAP7 fakeram macros in rows (address) and columns (data), smaller ones
// from flops. A read returns data in the next cycle, and rdata_o then holds
// that word through writes and idle cycles until the next read.
`include "lgn_assert.svh"

module lgn_ram_sp #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned FlopMaxBits = 4096;

  typedef enum int unsigned {
    KindFlops,
    Kind2048x39,
    Kind256x256,
    Kind256x32,
    Kind128x64,
    Kind64x256
  } kind_e;

  function automatic kind_e pick_kind();
    if (Depth * Width <= FlopMaxBits) return KindFlops;
    if (Depth <= 64) return Kind64x256;
    if (Depth <= 128) return Kind128x64;
    if (Depth <= 256) return (Width <= 64) ? Kind256x32 : Kind256x256;
    return Kind2048x39;
  endfunction

  localparam kind_e Kind = pick_kind();

  if (Kind == KindFlops) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] mem_view[2**AddrW];
    logic [Width-1:0] rdata_q;

    // Reads go through a view of 2^n words, zero past the last one, so that a
    // depth below a power of two leaves no address undefined in the netlist
    for (genvar word = 0; word < 2 ** AddrW; word++) begin : g_view
      if (word < Depth) begin : g_word
        assign mem_view[word] = mem_q[word];
      end else begin : g_pad
        assign mem_view[word] = '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) mem_q[addr_i] <= wdata_i;
        else rdata_q <= mem_view[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    localparam int unsigned MacroDepth =
        (Kind == Kind2048x39) ? 2048 :
        (Kind == Kind64x256) ? 64 :
        (Kind == Kind128x64) ? 128 : 256;
    localparam int unsigned MacroWidth =
        (Kind == Kind2048x39) ? 39 :
        (Kind == Kind256x32) ? 32 :
        (Kind == Kind128x64) ? 64 : 256;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (AddrW > MacroAddrW) ? AddrW - MacroAddrW : 1;

    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row, row_q;
    logic [Cols*MacroWidth-1:0] wdata_wide;
    logic [Cols*MacroWidth-1:0] row_rdata[2**RowW];
    logic read_q;
    logic [Width-1:0] hold_q;

    // Address split
    if (AddrW > MacroAddrW) begin : g_row_addr
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row = addr_i[AddrW-1:MacroAddrW];
    end else begin : g_one_row
      always_comb begin
        macro_addr = '0;
        macro_addr[AddrW-1:0] = addr_i;
      end
      assign row = '0;
    end

    always_comb begin
      wdata_wide = '0;
      wdata_wide[Width-1:0] = wdata_i;
    end

    // Macro array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_ce;
      assign row_ce = req_i && (row == RowW'(unsigned'(r)));
      for (genvar c = 0; c < Cols; c++) begin : g_col
        lgn_ram_macro #(
            .MacroDepth(MacroDepth),
            .MacroWidth(MacroWidth)
        ) u_macro (
            .clk_i  (clk_i),
            .ce_i   (row_ce),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_wide[c*MacroWidth+:MacroWidth]),
            .rdata_o(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Row numbers past the last row read the last row
    for (genvar r = Rows; r < 2 ** RowW; r++) begin : g_spare_row
      assign row_rdata[r] = row_rdata[Rows-1];
    end

    // Read data hold
    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
      if (req_i && !we_i) row_q <= row;
      if (read_q) hold_q <= rdata_o;
    end

    // The macros drive rd_out only in the cycle after a read, so we mux in
    // the held word for every other cycle.
    assign rdata_o = read_q ? row_rdata[row_q][Width-1:0] : hold_q;
  end

  // Assertions. The wrapper has no reset, so they start once req_i has
  // been driven to a known value.
`ifndef SYNTHESIS
  // verilator lint_off PROCASSINIT
  logic checks_on_q = 1'b0;
  // verilator lint_on PROCASSINIT
  always_ff @(posedge clk_i) begin
    if (!$isunknown(req_i)) checks_on_q <= 1'b1;
  end
`endif

  `LGN_ASSERT_KNOWN(a_req_known, req_i, clk_i, checks_on_q)
  `LGN_ASSERT(a_access_known, req_i |-> !$isunknown({we_i, addr_i}), clk_i, checks_on_q)
  `LGN_ASSERT(a_addr_range, req_i |-> 32'(addr_i) < Depth, clk_i, checks_on_q)

  if (Depth < 2) begin : g_bad_depth
    $error("lgn_ram_sp: Depth must be 2 or more");
  end

endmodule
