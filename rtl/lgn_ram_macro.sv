// One PDK memory macro, selected by its depth and width
module lgn_ram_macro #(
    parameter  int unsigned MacroDepth = 2048,
    parameter  int unsigned MacroWidth = 39,
    localparam int unsigned MacroAddrW = $clog2(MacroDepth)
) (
    input  logic                  clk_i,
    input  logic                  ce_i,
    input  logic                  we_i,
    input  logic [MacroAddrW-1:0] addr_i,
    input  logic [MacroWidth-1:0] wdata_i,
    output logic [MacroWidth-1:0] rdata_o
);

  if (MacroDepth == 2048 && MacroWidth == 39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 256 && MacroWidth == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 256 && MacroWidth == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 128 && MacroWidth == 64) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 64 && MacroWidth == 256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : g_unsupported
    $error("lgn_ram_macro: no macro of %0d x %0d", MacroDepth, MacroWidth);
  end

endmodule
