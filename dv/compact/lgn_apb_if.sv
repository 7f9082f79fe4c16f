// APB4 bus between the testbench master and the compact build
interface lgn_apb_if (
    input logic clk,
    input logic rst_n
);
  logic [19:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
endinterface
