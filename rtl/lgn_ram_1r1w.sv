// Two-port RAM wrapper with one write port and one read port on the same
// clock. Arrays of more than 4,096 bits are tiled from ASAP7 fakeregfile
// macros, smaller ones are flops. A read returns its word in the next cycle,
// and rdata_o is defined only in that cycle. A read of the address written in
// the same cycle is not allowed.
`include "lgn_assert.svh"

module lgn_ram_1r1w #(
    parameter  int unsigned Depth = 32,
    parameter  int unsigned Width = 46,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned FlopMaxBits = 4096;

  if (Depth * Width <= FlopMaxBits) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] mem_view[2**AddrW];
    logic [Width-1:0] rdata_q;

    // Addresses past the last word read zero
    for (genvar word = 0; word < 2 ** AddrW; word++) begin : g_view
      if (word < Depth) begin : g_word
        assign mem_view[word] = mem_q[word];
      end else begin : g_pad
        assign mem_view[word] = '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
      if (re_i) rdata_q <= mem_view[raddr_i];
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    localparam int unsigned MacroDepth = 32;
    localparam int unsigned MacroWidth = 46;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (AddrW > MacroAddrW) ? AddrW - MacroAddrW : 1;

    logic [MacroAddrW-1:0] macro_waddr, macro_raddr;
    logic [RowW-1:0] wrow, rrow;
    logic [Cols*MacroWidth-1:0] wdata_wide;
    logic [Cols*MacroWidth-1:0] row_rdata[Rows > 1 ? 2 ** RowW : 1];

    // Address split
    if (AddrW > MacroAddrW) begin : g_row_addr
      assign macro_waddr = waddr_i[MacroAddrW-1:0];
      assign macro_raddr = raddr_i[MacroAddrW-1:0];
      assign wrow = waddr_i[AddrW-1:MacroAddrW];
      assign rrow = raddr_i[AddrW-1:MacroAddrW];
    end else begin : g_one_row
      always_comb begin
        macro_waddr = '0;
        macro_raddr = '0;
        macro_waddr[AddrW-1:0] = waddr_i;
        macro_raddr[AddrW-1:0] = raddr_i;
      end
      assign wrow = '0;
      assign rrow = '0;
    end

    always_comb begin
      wdata_wide = '0;
      wdata_wide[Width-1:0] = wdata_i;
    end

    // Macro array, every bit written through its mask
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_we, row_re;
      assign row_we = we_i && (wrow == RowW'(unsigned'(r)));
      assign row_re = re_i && (rrow == RowW'(unsigned'(r)));
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeregfile_32x46 u_macro (
            .wclk     (clk_i),
            .wen_in   (row_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_wide[c*MacroWidth+:MacroWidth]),
            .wmask_in ('1),
            .rclk     (clk_i),
            .ren_in   (row_re),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Unused columns and bits of the last column are never read
    if (Rows > 1) begin : g_row_select
      logic [RowW-1:0] rrow_q;

      for (genvar r = Rows; r < 2 ** RowW; r++) begin : g_spare_row
        assign row_rdata[r] = row_rdata[Rows-1];
      end

      always_ff @(posedge clk_i) begin
        if (re_i) rrow_q <= rrow;
      end

      assign rdata_o = row_rdata[rrow_q][Width-1:0];
    end else begin : g_single_row
      assign rdata_o = row_rdata[0][Width-1:0];
    end
  end

  // Assertions. The wrapper has no reset, so they start once both enables
  // have been driven to known values.
`ifndef SYNTHESIS
  // verilator lint_off PROCASSINIT
  logic checks_on_q = 1'b0;
  // verilator lint_on PROCASSINIT
  always_ff @(posedge clk_i) begin
    if (!$isunknown({we_i, re_i})) checks_on_q <= 1'b1;
  end
`endif

  `LGN_ASSERT_KNOWN(a_enables_known, {we_i, re_i}, clk_i, checks_on_q)
  `LGN_ASSERT(a_write_known, we_i |-> !$isunknown(waddr_i), clk_i, checks_on_q)
  `LGN_ASSERT(a_read_known, re_i |-> !$isunknown(raddr_i), clk_i, checks_on_q)
  `LGN_ASSERT(a_write_range, we_i |-> 32'(waddr_i) < Depth, clk_i, checks_on_q)
  `LGN_ASSERT(a_read_range, re_i |-> 32'(raddr_i) < Depth, clk_i, checks_on_q)
  `LGN_ASSERT_NEVER(a_read_during_write, we_i && re_i && waddr_i == raddr_i, clk_i, checks_on_q)

  if (Depth < 2) begin : g_bad_depth
    $error("lgn_ram_1r1w: Depth must be 2 or more");
  end

endmodule
