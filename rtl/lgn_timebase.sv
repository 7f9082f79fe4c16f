// Measurement timebase. We keep the index of the sample just before the next
// measurement sample and compare it with the sample on the bus, so the latch
// is known one sample ahead and can rise in the cycle the bus loads. After an
// enable or a measurement the 64-bit target is formed in four 16-bit steps.
`include "lgn_assert.svh"

module lgn_timebase
  import lgn_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      bus_valid_i,
    input  sample_index_t             bus_index_i,
    input  logic          [SlotW-1:0] slot_i,
    input  logic                      slot_valid_i,
    input  logic                      enable_i,
    input  logic          [     31:0] period_i,
    input  sample_index_t             first_i,
    output logic                      meas_latch_o,
    output logic                      meas_start_o,
    output sample_index_t             meas_index_o
);

  localparam int unsigned PieceW = 16;
  localparam int unsigned Pieces = SampleIndexW / PieceW;
  localparam int unsigned PieceCountW = $clog2(Pieces);

  logic load;
  logic armed_q, arming_q, busy_q;
  logic [PieceCountW-1:0] piece_q;
  sample_index_t before_q;
  logic [31:0] addend_q;
  logic carry_q;
  logic match_q, latch_q;
  sample_index_t meas_index_q;
  logic start_arm, start_advance;
  logic [PieceW:0] piece_sum;

  assign load = slot_valid_i && (slot_i == '0);

  // Latch output
  assign meas_latch_o = load ? match_q : latch_q;
  assign meas_start_o = load && match_q;
  assign meas_index_o = meas_index_q;

  // Target sequencer
  assign start_arm = !busy_q && enable_i && !armed_q;
  assign start_advance = !busy_q && armed_q && meas_start_o;

  // The target register turns by one piece per step, so the adder always takes
  // its low piece and the 64-bit carry chain is cut into four short ones.
  assign piece_sum = {1'b0, before_q[PieceW-1:0]} + {1'b0, addend_q[PieceW-1:0]}
                   + (PieceW + 1)'(carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      piece_q  <= '0;
      armed_q  <= 1'b0;
      arming_q <= 1'b0;
      before_q <= '0;
      addend_q <= '0;
      carry_q  <= 1'b0;
    end else begin
      if (start_arm) begin
        // First - 1 is first plus all ones
        before_q <= first_i;
        addend_q <= '1;
        carry_q  <= 1'b0;
        arming_q <= 1'b1;
        piece_q  <= '0;
        busy_q   <= 1'b1;
      end else if (start_advance) begin
        addend_q <= period_i;
        carry_q  <= 1'b0;
        piece_q  <= '0;
        busy_q   <= 1'b1;
      end else if (busy_q) begin
        before_q <= {piece_sum[PieceW-1:0], before_q[SampleIndexW-1:PieceW]};
        addend_q <= {{PieceW{arming_q}}, addend_q[31:PieceW]};
        carry_q  <= piece_sum[PieceW];
        piece_q  <= piece_q + 1'b1;
        if (piece_q == PieceCountW'(Pieces - 1)) begin
          if (arming_q) armed_q <= enable_i;
          arming_q <= 1'b0;
          busy_q   <= 1'b0;
        end
      end
      if (!enable_i) armed_q <= 1'b0;
    end
  end

  // Prediction and hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= 1'b0;
      latch_q <= 1'b0;
      meas_index_q <= '0;
    end else begin
      match_q <= armed_q && enable_i && !busy_q && bus_valid_i && (bus_index_i == before_q);
      latch_q <= meas_latch_o;
      if (meas_start_o) meas_index_q <= bus_index_i;
    end
  end

  `LGN_ASSERT_KNOWN(a_latch_known, meas_latch_o)
  `LGN_ASSERT(a_latch_rises_on_load, $rose(meas_latch_o) |-> load)
  `LGN_ASSERT(a_advance_idle, meas_start_o && armed_q |-> !busy_q)
  `LGN_ASSERT(a_index_is_target, meas_start_o |-> bus_index_i == before_q + 64'd1)
  `LGN_ASSERT(a_steps_bounded, busy_q |-> ##[1:Pieces] !busy_q)
  `LGN_ASSERT_NEVER(a_armed_while_busy, busy_q && arming_q && armed_q)

endmodule
