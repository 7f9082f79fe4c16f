// Sample bus register, sample index and slot counter, with the check of
// the raw strobe period. A conditioned sample loads the bus, takes the next
// sample index and restarts the slot count at 0. The bus is valid for slots
// 0 to 7 or until the next sample, whichever comes first.
`include "lgn_assert.svh"

module lgn_sample_bus
  import lgn_pkg::*;
#(
    parameter int unsigned NumBands = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic strobe_i,

    input logic                cond_valid_i,
    input iq4_t [MaxBands-1:0] cond_i,

    output sample_bus_t             bus_o,
    output logic        [SlotW-1:0] slot_o,
    output logic                    slot_valid_o,
    output logic                    timing_error_o
);

  localparam int unsigned Period = SlotsPerBank;
  localparam int unsigned GapW = $clog2(Period + 2);

  // Strobe period check
  logic [GapW-1:0] gap_q;
  logic seen_q, error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q   <= '0;
      seen_q  <= 1'b0;
      error_q <= 1'b0;
    end else begin
      error_q <= strobe_i && seen_q && (gap_q != GapW'(Period));
      if (strobe_i) begin
        seen_q <= 1'b1;
        gap_q  <= GapW'(1);
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  assign timing_error_o = error_q;

  // Bus register and slot counter
  sample_index_t next_index_q;
  sample_bus_t bus_q;
  logic [SlotW-1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q <= '0;
      bus_q <= '0;
      slot_q <= '0;
    end else if (cond_valid_i) begin
      next_index_q <= next_index_q + 1'b1;
      bus_q.valid  <= 1'b1;
      bus_q.index  <= next_index_q;
      for (int unsigned band = 0; band < MaxBands; band++) begin
        bus_q.band[band] <= (band < NumBands) ? cond_i[band] : '0;
      end
      slot_q <= '0;
    end else if (bus_q.valid) begin
      if (slot_q == SlotW'(Period - 1)) bus_q.valid <= 1'b0;
      else slot_q <= slot_q + 1'b1;
    end
  end

  assign bus_o = bus_q;
  assign slot_o = slot_q;
  assign slot_valid_o = bus_q.valid;

  // Assertions
  `LGN_ASSERT(a_slot_restart, cond_valid_i |=> slot_o == '0 && slot_valid_o)
  `LGN_ASSERT(a_slot_steps,
              slot_valid_o && !cond_valid_i && slot_o != SlotW'(Period - 1) |=> slot_o == $past
              (slot_o) + 1'b1 && slot_valid_o)
  `LGN_ASSERT(a_index_steps, cond_valid_i |=> bus_o.index == $past(next_index_q))
  `LGN_ASSERT_KNOWN(a_inputs_known, {strobe_i, cond_valid_i})
  `LGN_COVER(c_early_strobe, strobe_i && seen_q && gap_q < GapW'(Period))
  `LGN_COVER(c_late_strobe, strobe_i && seen_q && gap_q > GapW'(Period))

endmodule
