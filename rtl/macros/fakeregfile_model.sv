// Behavioral core shared by the simulation models of the fakeregfile macros
module fakeregfile_model #(
    parameter  int unsigned Depth = 32,
    parameter  int unsigned Width = 46,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [Width-1:0] wdata_in,
    input  logic [Width-1:0] wmask_in,
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [Width-1:0] rdata_out
);

  logic [Width-1:0] mem[Depth];

  // Write port, bits with their mask bit set
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int unsigned word = 0; word < Depth; word++) mem[word] <= 'x;
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read port. Read data is defined only in the cycle after a read. A read
  // of the word written on the same edge returns unknown data, because the
  // platform gives no read-during-write behaviour. The check assumes that
  // both clocks are the same.
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
