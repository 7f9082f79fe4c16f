// Snapshot capture. Each L1 input sample is mixed down by its own NCO at the
// band IF, summed by an accumulate-and-dump filter whose dump times come from
// a rate NCO, and every dump is re-quantized to 4 bits. Four dumps make one
// snapshot word. Every step takes one cycle, so samples may arrive in any cycle.
`include "lgn_assert.svh"

module lgn_acq_capture
  import lgn_pkg::*;
  import lgn_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic abort_i,
    input cap_cfg_t cfg_i,
    input logic signed [CarrFreqW-1:0] if_i,

    input logic          sample_valid_i,
    input iq4_t          sample_i,
    input sample_index_t sample_index_i,

    output logic          first_o,
    output sample_index_t first_index_o,

    output logic                 write_o,
    output logic [SnapAddrW-1:0] write_addr_o,
    output logic [SnapDataW-1:0] write_data_o,
    output logic                 done_o
);

  // Run state and settings taken at the start
  logic run_q, seen_q;
  cap_cfg_t cfg_q;
  logic [CarrFreqW-1:0] if_q;
  logic take;

  assign take = run_q && sample_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      seen_q <= 1'b0;
      cfg_q <= '0;
      if_q <= '0;
    end else begin
      if (start_i) begin
        run_q <= 1'b1;
        seen_q <= 1'b0;
        cfg_q <= cfg_i;
        if_q <= $unsigned(if_i);
      end else if (abort_i || done_o) begin
        run_q <= 1'b0;
      end else if (take) begin
        seen_q <= 1'b1;
      end
    end
  end

  assign first_o = take && !seen_q;
  assign first_index_o = sample_index_i;

  // Mixer
  logic [CarrFreqW-1:0] phase_q;
  logic signed [3:0] cos_value, sin_value;
  logic mix_valid_q;
  logic signed [MixW-1:0] mix_i_q, mix_q_q;

  lgn_wipe_table u_mix_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(take),
      .index_i(phase_q[CarrFreqW-1-:WipeIndexW]),
      .cos_o  (cos_value),
      .sin_o  (sin_value)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      mix_valid_q <= 1'b0;
    end else begin
      mix_valid_q <= take && !abort_i;
      if (start_i) phase_q <= '0;
      else if (take) phase_q <= phase_q + if_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      mix_i_q <= MixW'(sample_i.i) * MixW'(cos_value) + MixW'(sample_i.q) * MixW'(sin_value);
      mix_q_q <= MixW'(sample_i.q) * MixW'(cos_value) - MixW'(sample_i.i) * MixW'(sin_value);
    end
  end

  // Accumulate and dump on the rate NCO carry
  logic [RateW-1:0] rate_phase_q;
  logic [RateW:0] rate_sum;
  logic signed [DumpSumW-1:0] sum_i_q, sum_q_q, next_i, next_q;
  logic dump_valid_q;
  logic signed [DumpSumW-1:0] dump_i_q, dump_q_q;

  assign rate_sum = {1'b0, rate_phase_q} + {1'b0, cfg_q.rate};
  assign next_i = sum_i_q + DumpSumW'(mix_i_q);
  assign next_q = sum_q_q + DumpSumW'(mix_q_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_phase_q <= '0;
      sum_i_q <= '0;
      sum_q_q <= '0;
      dump_valid_q <= 1'b0;
    end else begin
      dump_valid_q <= 1'b0;
      if (start_i) begin
        rate_phase_q <= '0;
        sum_i_q <= '0;
        sum_q_q <= '0;
      end else if (mix_valid_q && run_q) begin
        rate_phase_q <= rate_sum[RateW-1:0];
        if (rate_sum[RateW]) begin
          sum_i_q <= '0;
          sum_q_q <= '0;
          dump_valid_q <= 1'b1;
        end else begin
          sum_i_q <= next_i;
          sum_q_q <= next_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mix_valid_q && rate_sum[RateW]) begin
      dump_i_q <= next_i;
      dump_q_q <= next_q;
    end
  end

  // Re-quantization to 4 bits, rounding half up
  function automatic logic signed [SampleW-1:0] requant(logic signed [DumpSumW-1:0] value,
                                                        logic [ShiftW-1:0] shift);
    logic signed [DumpSumW:0] rounded, shifted;
    rounded = (DumpSumW + 1)'(value);
    if (shift != '0) rounded = rounded + ((DumpSumW + 1)'(1) <<< (shift - 1'b1));
    shifted = rounded >>> shift;
    if (shifted > 7) return SampleW'(7);
    if (shifted < -8) return SampleW'(-8);
    return SampleW'(shifted);
  endfunction

  // Word packing and RAM write
  logic [1:0] lane_q;
  logic [SnapDataW-1:0] word_q;
  logic [SnapAddrW-1:0] addr_q;
  logic write_q, last_word;
  iq4_t packed_sample;

  assign packed_sample = '{i: requant(dump_i_q, cfg_q.cap_shift), q: requant(dump_q_q, cfg_q.cap_shift)};
  assign last_word = addr_q == cfg_q.cap_len - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
      addr_q <= '0;
      write_q <= 1'b0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (write_q) begin
        addr_q <= addr_q + 1'b1;
        done_o <= last_word;
      end
      write_q <= 1'b0;
      if (start_i) begin
        lane_q <= '0;
        addr_q <= '0;
      end else if (dump_valid_q && run_q && !done_o && !(write_q && last_word)) begin
        lane_q  <= lane_q + 1'b1;
        write_q <= lane_q == 2'd3;
      end
      if (abort_i) write_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_valid_q) word_q[{lane_q, 3'b000}+:8] <= packed_sample;
  end

  assign write_o = write_q && run_q;
  assign write_addr_o = addr_q;
  assign write_data_o = word_q;

  // Assertions
  `LGN_ASSERT(a_rate_floor, run_q |-> cfg_q.rate >= MinRate)
  `LGN_ASSERT(a_sum_range, run_q |-> sum_i_q <= 16'sd3584 && sum_i_q >= -16'sd3584)
  `LGN_ASSERT(a_addr_range, write_o |-> 32'(write_addr_o) < SnapWords)
  `LGN_ASSERT_KNOWN(a_write_known, write_o)
  `LGN_COVER(c_capture_done, done_o)

endmodule
