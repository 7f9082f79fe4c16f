// Random writes and reads on the two ports of one RAM wrapper, checked
// against a word model
module ram_1r1w_driver #(
    parameter  int unsigned Depth = 32,
    parameter  int unsigned Width = 46,
    parameter  int unsigned Ops   = 4000,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input logic clk_i,
    output int unsigned checks_o,
    output int unsigned errors_o,
    output logic done_o
);

  logic we, re;
  logic [AddrW-1:0] waddr, raddr;
  logic [Width-1:0] wdata, rdata;
  logic [Width-1:0] model[int unsigned];
  logic [Width-1:0] expected;
  logic expected_valid;

  lgn_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  // Reads often follow the last writes, so they hit written words and
  // the word written one cycle earlier
  int unsigned recent[4];

  initial begin
    checks_o = 0;
    errors_o = 0;
    done_o = 0;
    we = 0;
    re = 0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    expected_valid = 0;
    foreach (recent[i]) recent[i] = 0;

    for (int unsigned op = 0; op < Ops; op++) begin
      @(negedge clk_i);

      // Read data of the previous edge, defined only after a read
      if (expected_valid) begin
        checks_o++;
        if (rdata !== expected) begin
          errors_o++;
          $error("ram %0dx%0d: rdata %h, expected %h", Depth, Width, rdata, expected);
        end
      end

      we = ($urandom_range(2) != 0);
      re = ($urandom_range(3) != 0);
      waddr = AddrW'($urandom_range(Depth - 1));
      raddr = AddrW'(($urandom_range(1) == 0) ? recent[$urandom_range(3)] : $urandom_range(Depth - 1));
      wdata = random_word();
      // A read of the word written in the same cycle is not allowed
      if (we && re && waddr == raddr) we = 0;

      @(posedge clk_i);
      expected_valid = re && model.exists(raddr);
      if (expected_valid) expected = model[raddr];
      if (we) begin
        model[waddr] = wdata;
        recent[op%4] = waddr;
      end
    end

    @(negedge clk_i);
    we = 0;
    re = 0;
    done_o = 1;
  end

endmodule
