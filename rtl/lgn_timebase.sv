// Measurement timebase. We keep the index of the sample just before the next
// measurement sample and compare it with the sample on the bus, so the latch
// is known one sample ahead and can rise in the cycle the bus loads. After a
// measurement the 64-bit target advances by the period in two 32-bit steps.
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

  typedef enum logic [1:0] {
    AddIdle = 2'd0,
    AddHigh = 2'd1
  } add_state_e;

  logic load;
  logic armed_q, arming_q;
  add_state_e add_state_q;
  sample_index_t before_q;
  logic [31:0] high_operand_q;
  logic carry_q;
  logic match_q, latch_q;
  sample_index_t meas_index_q;
  logic start_arm, start_advance;
  logic [31:0] low_a, low_b;
  logic [32:0] low_sum;

  assign load = slot_valid_i && (slot_i == '0);

  // Latch output
  assign meas_latch_o = load ? match_q : latch_q;
  assign meas_start_o = load && match_q;
  assign meas_index_o = meas_index_q;

  // Target sequencer
  assign start_arm = (add_state_q == AddIdle) && enable_i && !armed_q && !arming_q;
  assign start_advance = (add_state_q == AddIdle) && armed_q && meas_start_o;
  assign low_a = start_arm ? first_i[31:0] : before_q[31:0];
  assign low_b = start_arm ? 32'hFFFF_FFFF : period_i;
  assign low_sum = {1'b0, low_a} + {1'b0, low_b};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_state_q <= AddIdle;
      armed_q <= 1'b0;
      arming_q <= 1'b0;
      before_q <= '0;
      high_operand_q <= '0;
      carry_q <= 1'b0;
    end else begin
      case (add_state_q)
        AddIdle: begin
          if (start_arm || start_advance) begin
            before_q[31:0] <= low_sum[31:0];
            carry_q <= low_sum[32];
            // The high word of first - 1 adds all ones
            high_operand_q <= start_arm ? first_i[63:32] : before_q[63:32];
            arming_q <= start_arm;
            add_state_q <= AddHigh;
          end
        end
        AddHigh: begin
          before_q[63:32] <= high_operand_q + (arming_q ? 32'hFFFF_FFFF : 32'h0) + 32'(carry_q);
          if (arming_q) armed_q <= enable_i;
          arming_q <= 1'b0;
          add_state_q <= AddIdle;
        end
        default: add_state_q <= AddIdle;
      endcase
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
      match_q <= armed_q && enable_i && (add_state_q == AddIdle) && bus_valid_i &&
                 (bus_index_i == before_q);
      latch_q <= meas_latch_o;
      if (meas_start_o) meas_index_q <= bus_index_i;
    end
  end

  `LGN_ASSERT_KNOWN(a_latch_known, meas_latch_o)
  `LGN_ASSERT(a_latch_rises_on_load, $rose(meas_latch_o) |-> load)
  `LGN_ASSERT(a_advance_idle, meas_start_o && armed_q |-> add_state_q == AddIdle)
  `LGN_ASSERT(a_index_is_target, meas_start_o |-> bus_index_i == before_q + 64'd1)

endmodule
