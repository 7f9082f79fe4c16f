// Configuration stores of the banks behind the register stage of the core, for the
// channel-control testbenches (needs clk, rst_n, cfg_req, cfg_req_q, bank_rsp, cfg_rsp, cfg)

  always_ff @(posedge clk) cfg_req_q <= rst_n ? cfg_req : '0;

  for (genvar k = 0; k < NumChannels / 8; k++) begin : g_bank
    lgn_bank_cfg #(
        .BankIndex(k)
    ) u_bank_cfg (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .cfg_req_i(cfg_req_q),
        .cfg_rsp_o(bank_rsp[k]),
        .cfg_o    (cfg[k*8+:8])
    );
  end

  always_comb begin
    cfg_rsp = '0;
    for (int k = 0; k < NumChannels / 8; k++) cfg_rsp = cfg_rsp | bank_rsp[k];
  end
