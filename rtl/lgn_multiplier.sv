// Signed product written out as gates: rows of AND terms (Baugh-Wooley with
// one row of constants), a carry-save tree and a Kogge-Stone adder. We use it
// where synthesis sized a * too lightly for the full build's wires. The
// product is exact modulo 2^ProdW, so a ProdW of AW + BW gives every product
// whole, and AW + BW - 1 those of a magnitude below 2^(AW + BW - 2).
module lgn_multiplier #(
    parameter int unsigned AW = 16,
    parameter int unsigned BW = 16,
    parameter int unsigned ProdW = AW + BW
) (
    input  logic signed [AW-1:0]    a_i,
    input  logic signed [BW-1:0]    b_i,
    output logic signed [ProdW-1:0] prod_o
);

  localparam int unsigned Rows = BW + 1;

  logic [ProdW-1:0] rows[Rows];
  logic [ProdW-1:0] sum_row, carry_row;

  always_comb begin
    logic [ProdW-1:0] fix, sum, carry, generate_bits, propagate_bits;
    int unsigned count, next;

    sum = '0;
    carry = '0;
    next = 0;

    // Rows, the sign terms inverted and balanced by the constant row
    fix = '0;
    for (int unsigned i = 0; i < BW; i++) begin
      rows[i] = '0;
      for (int unsigned j = 0; j < AW; j++) begin
        if ((i == BW - 1) != (j == AW - 1)) begin
          rows[i][i+j] = !(a_i[j] && b_i[i]);
          fix = fix - (ProdW'(1'b1) << (i + j));
        end else begin
          rows[i][i+j] = a_i[j] && b_i[i];
        end
      end
    end
    rows[Rows-1] = fix;

    // Carry-save tree, three rows into two at each level
    count = Rows;
    for (int unsigned level = 0; level < Rows; level++) begin
      if (count > 2) begin
        next = 0;
        for (int unsigned k = 0; k + 2 < count; k += 3) begin
          sum = rows[k] ^ rows[k+1] ^ rows[k+2];
          carry = ((rows[k] & rows[k+1]) | (rows[k] & rows[k+2]) | (rows[k+1] & rows[k+2])) << 1;
          rows[next] = sum;
          rows[next+1] = carry;
          next += 2;
        end
        for (int unsigned k = count - count % 3; k < count; k++) begin
          rows[next] = rows[k];
          next += 1;
        end
        count = next;
      end
    end
    sum_row = rows[0];
    carry_row = rows[1];

    // Kogge-Stone carries
    generate_bits = sum_row & carry_row;
    propagate_bits = sum_row ^ carry_row;
    for (int unsigned span = 1; span < ProdW; span *= 2) begin
      for (int unsigned k = ProdW - 1; k >= span; k--) begin
        generate_bits[k] = generate_bits[k] | (propagate_bits[k] & generate_bits[k-span]);
        propagate_bits[k] = propagate_bits[k] & propagate_bits[k-span];
      end
    end
    prod_o = $signed(sum_row ^ carry_row ^ {generate_bits[ProdW-2:0], 1'b0});
  end

  if (ProdW + 1 < AW + BW || AW < 2 || BW < 2) begin : g_bad_widths
    $error("lgn_multiplier: ProdW must be at least AW + BW - 1, and AW and BW at least 2");
  end

endmodule
