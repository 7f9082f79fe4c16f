// Formal harness of the generation checker of lgn_gain, every input free
module lgn_gain_gen_formal
  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import lgn_gain_pkg::*;
#(
    parameter int unsigned NumChannels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         status_valid_i,
    input gain_status_t status_i,
    input logic         cmd_valid_i,
    input chan_cmd_t    cmd_i,
    input logic         jerk_valid_i,
    input aid_jerk_t    jerk_i,
    input logic         result_ready_i,
    input reg_req_t     reg_req_i
);

  logic result_valid, limit;
  gain_result_t result;
  reg_rsp_t reg_rsp;

  lgn_gain #(
      .NumChannels(NumChannels)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .status_valid_i(status_valid_i),
      .status_i      (status_i),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_i         (cmd_i),
      .jerk_valid_i  (jerk_valid_i),
      .jerk_i        (jerk_i),
      .result_valid_o(result_valid),
      .result_o      (result),
      .result_ready_i(result_ready_i),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp),
      .limit_o       (limit)
  );

  lgn_gain_gen_props #(
      .NumChannels(NumChannels)
  ) u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_i         (cmd_i),
      .result_valid_o(result_valid),
      .result_o      (result),
      .result_ready_i(result_ready_i),
      .table_gen_i   (u_dut.gen_q[NumChannels-1:0]),
      .table_active_i(u_dut.active_q[NumChannels-1:0])
  );

  // Reset in the first cycle
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

endmodule
