// Record builder as the proofs see it: one record offered at a time, and
// sixteen beats after each take with the last one marked
module lgn_builder_formal
  import lgn_meas_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic req_valid_i,
    input  logic take_i,
    input  logic beat_valid_i,
    input  logic beat_ready_i,
    input  logic beat_last_i,
    output logic busy_o
);

  logic busy_q;
  logic [BeatW-1:0] beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      beats_q <= '0;
    end else if (take_i) begin
      busy_q <= 1'b1;
      beats_q <= '0;
    end else if (beat_valid_i && beat_ready_i) begin
      beats_q <= beats_q + 1'b1;
      if (beat_last_i) busy_q <= 1'b0;
    end
  end

  always_comb begin
    assume (!req_valid_i || !busy_q);
    assume (!beat_valid_i || busy_q);
    assume (!beat_valid_i || beat_last_i == (beats_q == '1));
  end

  assign busy_o = busy_q;

endmodule
