// Formal harness of lgn_record_fifo
module lgn_record_fifo_formal
  import lgn_pkg::*;
  import lgn_meas_pkg::*;
#(
    parameter int unsigned Records = 2
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                req_valid_i,
    input logic                beat_valid_i,
    input logic [AxiDataW-1:0] beat_data_i,
    input logic                beat_last_i,
    input reg_req_t            reg_req_i
);

  logic run, take, drop, beat_ready, meas_record, overrun, busy;
  reg_rsp_t reg_rsp;

  lgn_record_fifo #(
      .Records(Records)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_o        (run),
      .req_valid_i  (req_valid_i),
      .take_o       (take),
      .drop_o       (drop),
      .beat_valid_i (beat_valid_i),
      .beat_data_i  (beat_data_i),
      .beat_last_i  (beat_last_i),
      .beat_ready_o (beat_ready),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp),
      .meas_record_o(meas_record),
      .overrun_o    (overrun)
  );

  lgn_record_fifo_props #(
      .Records(Records)
  ) u_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .take_o    (take),
      .drop_o    (drop),
      .reg_req_i (reg_req_i),
      .reg_rsp_o (reg_rsp),
      .ram_req_i (u_dut.u_ram.req_i),
      .ram_we_i  (u_dut.u_ram.we_i),
      .ram_addr_i(u_dut.u_ram.addr_i)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  lgn_builder_formal u_builder (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_i),
      .take_i      (take),
      .beat_valid_i(beat_valid_i),
      .beat_ready_i(beat_ready),
      .beat_last_i (beat_last_i),
      .busy_o      (busy)
  );

endmodule
