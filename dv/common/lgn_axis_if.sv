// AXI4-Stream link of the aiding records into the block
interface lgn_axis_if (
    input logic clk,
    input logic rst_n
);
  logic [127:0] tdata;
  logic tvalid;
  logic tready;
  logic tlast;
endinterface
