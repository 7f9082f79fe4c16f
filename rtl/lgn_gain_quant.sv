// Fits a requested interval to the tracked component's period: a multiple of
// the period from above, or the largest divisor of it from below. Remainders
// are formed bit-serially, one bit per cycle.
`include "lgn_assert.svh"

module lgn_gain_quant
  import lgn_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 start_i,
    input logic [IntervalW-1:0] request_i,
    input logic [  PeriodW-1:0] period_i,
    input logic                 synced_i,
    input logic                 pilot_i,

    output logic                 done_o,
    output logic [IntervalW-1:0] interval_o
);

  localparam int unsigned RemW = PeriodW;
  localparam int unsigned StepW = $clog2(RemW + 1);

  typedef enum logic [1:0] {
    StIdle,
    StMultiple,
    StDivisor
  } state_e;

  state_e state_q;
  logic [RemW-1:0] dividend_q, divisor_q, rem_q;
  logic [StepW-1:0] step_q;
  logic [IntervalW-1:0] request_q, candidate_q, interval_q;
  logic done_q;

  // One restoring step
  logic [RemW:0] shifted;
  logic [RemW-1:0] rem_next;
  logic last_step;
  logic dividend_msb;
  logic [RemW-1:0] dividend_left;

  assign dividend_left = dividend_q << step_q;
  assign dividend_msb = dividend_left[RemW-1];

  assign shifted = {rem_q, dividend_msb};
  assign rem_next = (shifted >= {1'b0, divisor_q}) ? RemW'(shifted - {1'b0, divisor_q}) :
                                                     RemW'(shifted);
  assign last_step = step_q == StepW'(RemW - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      dividend_q <= '0;
      divisor_q <= '0;
      rem_q <= '0;
      step_q <= '0;
      request_q <= '0;
      candidate_q <= '0;
      interval_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        StIdle: begin
          if (start_i) begin
            request_q <= request_i;
            rem_q <= '0;
            step_q <= '0;
            if (period_i < RemW'(2'd2)) begin
              // A data symbol of one epoch or less ends at every epoch edge,
              // so only a pilot keeps the request here.
              interval_q <= pilot_i ? request_i : IntervalW'(1);
              done_q <= 1'b1;
            end else if (!synced_i) begin
              interval_q <= IntervalW'(1);
              done_q <= 1'b1;
            end else if (RemW'(request_i) >= period_i) begin
              dividend_q <= RemW'(request_i);
              divisor_q <= period_i;
              state_q <= StMultiple;
            end else begin
              dividend_q <= period_i;
              divisor_q <= RemW'(request_i);
              candidate_q <= request_i;
              state_q <= StDivisor;
            end
          end
        end
        StMultiple: begin
          rem_q <= rem_next;
          step_q <= step_q + 1'b1;
          if (last_step) begin
            interval_q <= request_q - IntervalW'(rem_next);
            done_q <= 1'b1;
            state_q <= StIdle;
          end
        end
        StDivisor: begin
          rem_q <= rem_next;
          step_q <= step_q + 1'b1;
          if (last_step) begin
            rem_q <= '0;
            step_q <= '0;
            if (rem_next == '0) begin
              interval_q <= candidate_q;
              done_q <= 1'b1;
              state_q <= StIdle;
            end else begin
              candidate_q <= candidate_q - 1'b1;
              divisor_q <= RemW'(candidate_q - 1'b1);
            end
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  assign done_o = done_q;
  assign interval_o = interval_q;

  `LGN_ASSERT_NEVER(a_start_busy, start_i && state_q != StIdle)
  `LGN_ASSERT_NEVER(a_zero_divisor, state_q != StIdle && divisor_q == '0)
  `LGN_ASSERT(a_interval_range, done_o |-> interval_o != '0)
  `LGN_ASSERT(a_short_symbol, start_i && !pilot_i && period_i < RemW'(2'd2) |=>
              done_o && interval_o == IntervalW'(1'b1))

endmodule
