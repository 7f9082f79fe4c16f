// Formal harness of lgn_code_ram
module lgn_code_ram_formal
  import lgn_pkg::*;
#(
    parameter int unsigned NumBanks = 8
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic       [NumBanks-1:0] bank_req_i,
    input cram_read_t [NumBanks-1:0] bank_read_i,
    input logic                      acq_req_i,
    input cram_read_t                acq_read_i,
    input reg_req_t                  reg_req_i
);

  logic [NumBanks-1:0] bank_gnt, bank_rvalid;
  logic acq_gnt, acq_rvalid;
  cram_rdata_t bank_rdata;
  reg_rsp_t reg_rsp;

  lgn_code_ram #(
      .NumBanks(NumBanks)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bank_req_i   (bank_req_i),
      .bank_read_i  (bank_read_i),
      .bank_gnt_o   (bank_gnt),
      .bank_rvalid_o(bank_rvalid),
      .bank_rdata_o (bank_rdata),
      .acq_req_i    (acq_req_i),
      .acq_read_i   (acq_read_i),
      .acq_gnt_o    (acq_gnt),
      .acq_rvalid_o (acq_rvalid),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp)
  );

  lgn_code_ram_props #(
      .NumBanks(NumBanks)
  ) u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bank_req_i   (bank_req_i),
      .bank_gnt_o   (bank_gnt),
      .bank_rvalid_o(bank_rvalid),
      .acq_req_i    (acq_req_i),
      .acq_gnt_o    (acq_gnt),
      .acq_rvalid_o (acq_rvalid)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

endmodule
