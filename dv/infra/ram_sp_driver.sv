// Random reads and writes on one RAM wrapper, checked against a word model
module ram_sp_driver #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    parameter  int unsigned Ops   = 4000,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input logic clk_i,
    output int unsigned checks_o,
    output int unsigned errors_o,
    output logic done_o
);

  logic req, we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata, rdata;
  logic [Width-1:0] model[int unsigned];
  logic [Width-1:0] expected;
  logic expected_valid;
  int unsigned hot[16];

  lgn_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  function automatic int unsigned pick_addr();
    // Mostly a small hot set, so reads often hit written words, and rows
    // of a multi-row array are crossed
    if ($urandom_range(3) != 0) return hot[$urandom_range(15)];
    return $urandom_range(Depth - 1);
  endfunction

  initial begin
    checks_o = 0;
    errors_o = 0;
    done_o = 0;
    req = 0;
    we = 0;
    addr = '0;
    wdata = '0;
    expected_valid = 0;
    foreach (hot[i]) hot[i] = $urandom_range(Depth - 1);
    hot[0] = 0;
    hot[1] = Depth - 1;

    for (int unsigned op = 0; op < Ops; op++) begin
      @(negedge clk_i);

      // Check the read data left by the previous edge
      if (expected_valid) begin
        checks_o++;
        if (rdata !== expected) begin
          errors_o++;
          $error("ram %0dx%0d: rdata %h, expected %h", Depth, Width, rdata, expected);
        end
      end

      // Next operation
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3, 4: begin
          req = 1;
          we  = 0;
        end
        5, 6, 7: begin
          req = 1;
          we  = 1;
        end
        default: begin
          req = 0;
          we  = $urandom_range(1);
        end
      endcase
      addr  = AddrW'(pick_addr());
      wdata = random_word();

      @(posedge clk_i);
      if (req && we) begin
        model[addr] = wdata;
      end else if (req) begin
        expected_valid = model.exists(addr);
        if (expected_valid) expected = model[addr];
      end
    end

    @(negedge clk_i);
    req = 0;
    done_o = 1;
  end

endmodule
