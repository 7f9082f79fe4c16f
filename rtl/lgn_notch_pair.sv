// Two cascaded notch filters of one band and their registers. The second filter
// adapts on the first one's notch output, and the sample that leaves the pair has
// the tone of every locked filter taken off. A sample that comes less than eight
// cycles after the one before passes unchanged, because the filters' steps are
// still busy with that one.
`include "lgn_assert.svh"

module lgn_notch_pair
  import lgn_pkg::*;
  import lgn_notch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // valid_next_i is high in the cycle before valid_i
    input  logic          valid_next_i,
    input  logic          valid_i,
    input  notch_sample_t x_i,
    output logic          valid_o,
    output notch_sample_t out_o,
    output logic          event_o,

    // Register access decoded by the conditioning block, answered there
    input  logic                access_i,
    input  logic                write_i,
    input  logic [         5:0] offset_i,
    input  logic [RegDataW-1:0] wdata_i,
    output logic                error_o,
    output logic [RegDataW-1:0] rdata_o
);

  // The output is formed in stage 4 and then held back to a whole sample period, so
  // that the sample bus keeps the same slot phase against the strobe as without filters
  localparam int unsigned OutStage = 4;
  localparam int unsigned Latency = 8;
  localparam int unsigned Spacing = 8;
  localparam int unsigned GapW = $clog2(Spacing + 1);

  // Sample spacing, decided a cycle ahead so that the filters' step 0 starts from a flop
  logic [GapW-1:0] gap_q;
  logic take_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q  <= GapW'(Spacing);
      take_q <= 1'b0;
    end else begin
      if (valid_i) gap_q <= GapW'(1);
      else if (gap_q < GapW'(Spacing)) gap_q <= gap_q + 1'b1;
      take_q <= valid_next_i && !valid_i && (gap_q >= GapW'(Spacing - 1));
    end
  end

  // Input delay line
  logic [Latency:1] valid_q;
  logic [OutStage:1] taken_q;
  notch_sample_t x_q[OutStage:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      taken_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], valid_i};
      taken_q <= {taken_q[OutStage-1:1], take_q};
    end
  end

  always_ff @(posedge clk_i) begin
    x_q[1] <= x_i;
    for (int unsigned k = 2; k <= OutStage; k++) x_q[k] <= x_q[k-1];
  end

  // Registers
  notch_cfg_t cfg_q[NotchFilters];
  logic [NotchFilters-1:0] sticky_q;
  notch_status_t status[NotchFilters];
  logic [NotchFilters-1:0] lock, filter_event;
  logic filter_index;
  logic [4:0] reg_offset;

  // Only the threshold and control fields are written
  logic unused_wdata;

  assign unused_wdata = ^wdata_i[RegDataW-1:TonePowerW];
  assign filter_index = offset_i[5];
  assign reg_offset   = offset_i[4:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < NotchFilters; k++) begin
        cfg_q[k] <= '{
            enable: 1'b0,
            pole: PoleReset,
            step: StepReset,
            avg: AvgReset,
            thresh: ThreshReset
        };
      end
      sticky_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NotchFilters; k++) begin
        logic selected;
        selected = access_i && write_i && (filter_index == k[0]);
        if (selected && reg_offset == NotchOffCtrl) begin
          cfg_q[k].enable <= wdata_i[0];
          cfg_q[k].pole <= wdata_i[7:4];
          cfg_q[k].step <= wdata_i[11:8];
          cfg_q[k].avg <= wdata_i[15:12];
        end
        if (selected && reg_offset == NotchOffThresh) cfg_q[k].thresh <= wdata_i[TonePowerW-1:0];
        if (filter_event[k]) sticky_q[k] <= 1'b1;
        else if (selected && reg_offset == NotchOffStatus && wdata_i[1]) sticky_q[k] <= 1'b0;
      end
    end
  end

  always_comb begin
    notch_status_t selected_status;
    selected_status = status[filter_index];
    rdata_o = '0;
    error_o = 1'b0;
    case (reg_offset)
      NotchOffCtrl: begin
        rdata_o[0] = cfg_q[filter_index].enable;
        rdata_o[7:4] = cfg_q[filter_index].pole;
        rdata_o[11:8] = cfg_q[filter_index].step;
        rdata_o[15:12] = cfg_q[filter_index].avg;
      end
      NotchOffThresh: rdata_o = RegDataW'(cfg_q[filter_index].thresh);
      NotchOffStatus: rdata_o[1:0] = {sticky_q[filter_index], selected_status.lock};
      NotchOffFreq: begin
        rdata_o = $unsigned(RegDataW'(selected_status.freq));
        error_o = write_i;
      end
      NotchOffPower: begin
        rdata_o = RegDataW'(selected_status.power);
        error_o = write_i;
      end
      NotchOffZero: begin
        rdata_o = {selected_status.zero_im, selected_status.zero_re};
        error_o = write_i;
      end
      default: error_o = 1'b1;
    endcase
    if (write_i) rdata_o = '0;
  end

  // Filters, the second one a cycle behind so that its input is the first one's output
  notch_tone_t tone[NotchFilters];
  notch_sample_t notch_out[NotchFilters];

  lgn_notch u_first (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cfg_i   (cfg_q[0]),
      .start_i (take_q),
      .x_i     (x_q[2]),
      .tone_o  (tone[0]),
      .y_o     (notch_out[0]),
      .lock_o  (lock[0]),
      .event_o (filter_event[0]),
      .status_o(status[0])
  );

  lgn_notch u_second (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cfg_i   (cfg_q[1]),
      .start_i (taken_q[1]),
      .x_i     (notch_out[0]),
      .tone_o  (tone[1]),
      .y_o     (notch_out[1]),
      .lock_o  (lock[1]),
      .event_o (filter_event[1]),
      .status_o(status[1])
  );

  // Output: the sample less the tones of the locked filters
  localparam int unsigned SumW = ToneW + 2;

  function automatic logic signed [NotchSampleW-1:0] sat_out(logic signed [SumW-1:0] value);
    if (value > SumW'(2 ** (NotchSampleW - 1) - 1))
      return NotchSampleW'(2 ** (NotchSampleW - 1) - 1);
    if (value < -SumW'(2 ** (NotchSampleW - 1))) return NotchSampleW'(-(2 ** (NotchSampleW - 1)));
    return NotchSampleW'(value);
  endfunction

  notch_tone_t removed[NotchFilters];
  notch_sample_t out_q[Latency:OutStage+1];
  logic event_q;

  always_comb begin
    for (int unsigned k = 0; k < NotchFilters; k++) begin
      removed[k] = (taken_q[OutStage] && lock[k]) ? tone[k] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[OutStage]) begin
      out_q[OutStage+1].re <= sat_out(
          SumW'(x_q[OutStage].re) - SumW'(removed[0].re) - SumW'(removed[1].re)
      );
      out_q[OutStage+1].im <= sat_out(
          SumW'(x_q[OutStage].im) - SumW'(removed[0].im) - SumW'(removed[1].im)
      );
    end
    for (int unsigned k = OutStage + 2; k <= Latency; k++) begin
      if (valid_q[k-1]) out_q[k] <= out_q[k-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) event_q <= 1'b0;
    else event_q <= |filter_event;
  end

  assign valid_o = valid_q[Latency];
  assign out_o   = out_q[Latency];
  assign event_o = event_q;

  // Assertions
  `LGN_ASSERT(a_latency, valid_i |-> ##Latency valid_o)
  `LGN_ASSERT(a_take_spacing, take_q == (valid_i && (gap_q >= GapW'(Spacing))))
  `LGN_ASSERT(a_valid_announced, valid_i == $past(valid_next_i))
  `LGN_ASSERT_KNOWN(a_valid_known, {valid_i, valid_o, event_o})
  `LGN_ASSERT(a_out_known, valid_o |-> !$isunknown(out_o))
  `LGN_COVER(c_close_sample, valid_i && !take_q)
  `LGN_COVER(c_both_locked, &lock)

endmodule
