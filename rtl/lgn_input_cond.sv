// Input conditioning of one band. Each raw sample passes DC removal, pulse
// blanking, the two notch filters (where built) and re-quantization by the
// gain, and leaves six cycles after its strobe, or fourteen with the notch
// filters. AGC statistics are taken from the raw sample beside the chain.
`include "lgn_assert.svh"

module lgn_input_cond
  import lgn_pkg::*;
  import lgn_notch_pkg::*;
#(
    parameter bit HasNotch = 1'b1,
    localparam int unsigned Latency = HasNotch ? 14 : 6
) (
    input logic clk_i,
    input logic rst_ni,

    input logic strobe_i,
    input iq4_t raw_i,

    output logic valid_o,
    output iq4_t sample_o,

    output logic notch_event_o,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o
);

  localparam int unsigned DcFracW = 16;
  localparam int unsigned ErrW = SampleW + DcFracW + 2;
  localparam int unsigned DcOutShift = DcFracW - 4;
  localparam int unsigned DiffW = ErrW - DcOutShift;
  localparam int unsigned MagW = DiffW + 1;
  localparam int unsigned PowW = 2 * DiffW;
  localparam int unsigned PowWindow = 8;
  localparam int unsigned PowSumW = PowW + unsigned'($clog2(PowWindow));
  localparam int unsigned GainW = 8;
  localparam int unsigned HoldW = 16;
  localparam int unsigned AgcWindowW = 24;
  localparam int unsigned AgcCountW = AgcWindowW + 1;
  localparam int unsigned AgcBins = 8;
  localparam int unsigned RawMagW = SampleW + 1;

  typedef logic signed [ErrW-1:0] err_t;
  typedef logic signed [DiffW-1:0] diff_t;

  localparam err_t DcMin = -(err_t'(1) <<< (SampleW - 1 + DcFracW));
  localparam err_t DcMax = (err_t'(1) <<< (SampleW - 1 + DcFracW)) - (err_t'(1) <<< DcFracW);

  // Register offsets
  localparam logic [10:0] OffCtrl = 11'h000;
  localparam logic [10:0] OffDcShift = 11'h004;
  localparam logic [10:0] OffGain = 11'h008;
  localparam logic [10:0] OffBlankMag = 11'h010;
  localparam logic [10:0] OffBlankPow = 11'h014;
  localparam logic [10:0] OffBlankHold = 11'h018;
  localparam logic [10:0] OffBlankCount = 11'h01C;
  localparam logic [10:0] OffAgcWindow = 11'h020;
  localparam logic [10:0] OffAgcThresh = 11'h024;
  localparam logic [10:0] OffAgcSeq = 11'h028;
  localparam logic [10:0] OffAgcAbove = 11'h02C;
  localparam logic [10:0] OffAgcHist = 11'h030;
  localparam logic [10:0] OffDcEstI = 11'h050;
  localparam logic [10:0] OffDcEstQ = 11'h054;

  // Configuration registers
  logic dc_en_q, mag_en_q, pow_en_q;
  logic [3:0] dc_shift_q;
  logic [GainW-1:0] gain_q;
  logic [MagW-1:0] mag_thr_q;
  logic [PowSumW-1:0] pow_thr_q;
  logic [HoldW-1:0] hold_len_q;
  logic [AgcWindowW-1:0] agc_window_q;
  logic [3:0] agc_thresh_q;
  logic blank_en;

  assign blank_en = mag_en_q || pow_en_q;

  // Register access
  logic access, write, count_clear, agc_restart;
  logic [10:0] offset;
  reg_rsp_t rsp_q;

  assign access = reg_req_i.valid && !rsp_q.ready;
  assign write = access && reg_req_i.write;
  assign offset = {reg_req_i.addr[10:2], 2'b00};
  assign count_clear = write && offset == OffBlankCount;
  assign agc_restart = write && (offset == OffAgcWindow || offset == OffAgcThresh);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_en_q <= 1'b0;
      mag_en_q <= 1'b0;
      pow_en_q <= 1'b0;
      dc_shift_q <= 4'd12;
      gain_q <= GainW'(16);
      mag_thr_q <= '0;
      pow_thr_q <= '0;
      hold_len_q <= '0;
      agc_window_q <= '0;
      agc_thresh_q <= '0;
    end else if (write) begin
      case (offset)
        OffCtrl: {pow_en_q, mag_en_q, dc_en_q} <= reg_req_i.wdata[2:0];
        OffDcShift: dc_shift_q <= reg_req_i.wdata[3:0];
        OffGain: gain_q <= reg_req_i.wdata[GainW-1:0];
        OffBlankMag: mag_thr_q <= reg_req_i.wdata[MagW-1:0];
        OffBlankPow: pow_thr_q <= reg_req_i.wdata[PowSumW-1:0];
        OffBlankHold: hold_len_q <= reg_req_i.wdata[HoldW-1:0];
        OffAgcWindow: agc_window_q <= reg_req_i.wdata[AgcWindowW-1:0];
        OffAgcThresh: agc_thresh_q <= reg_req_i.wdata[3:0];
        default: ;
      endcase
    end
  end

  // Capture (S0)
  logic v1_q;
  iq4_t raw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) v1_q <= 1'b0;
    else v1_q <= strobe_i;
  end

  always_ff @(posedge clk_i) begin
    if (strobe_i) raw_q <= raw_i;
  end

  // DC error (S1)
  logic v2_q;
  err_t dc_i_q, dc_q_q, err_i_q, err_q_q, base_i_q, base_q_q;
  err_t base_i, base_q;

  function automatic err_t scaled(logic signed [SampleW-1:0] x);
    return err_t'(x) <<< DcFracW;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) v2_q <= 1'b0;
    else v2_q <= v1_q;
  end

  assign base_i = dc_en_q ? dc_i_q : err_t'(0);
  assign base_q = dc_en_q ? dc_q_q : err_t'(0);

  // Add the error to the estimate it was formed against. A strobe in the next
  // cycle then replaces the update of this one rather than adding to it, which
  // keeps the estimate in range.
  always_ff @(posedge clk_i) begin
    if (v1_q) begin
      base_i_q <= base_i;
      base_q_q <= base_q;
      err_i_q <= scaled(raw_q.i) - base_i;
      err_q_q <= scaled(raw_q.q) - base_q;
    end
  end

  // DC estimate update, difference, magnitude and power (S2)
  logic v3_q;
  diff_t diff_i, diff_q, diff_i_q, diff_q_q;
  logic [MagW-1:0] mag_q;
  logic [  PowW:0] pow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_i_q <= '0;
      dc_q_q <= '0;
    end else if (!dc_en_q) begin
      dc_i_q <= '0;
      dc_q_q <= '0;
    end else if (v2_q) begin
      dc_i_q <= base_i_q + (err_i_q >>> dc_shift_q);
      dc_q_q <= base_q_q + (err_q_q >>> dc_shift_q);
    end
  end

  assign diff_i = diff_t'(err_i_q >>> DcOutShift);
  assign diff_q = diff_t'(err_q_q >>> DcOutShift);

  function automatic logic [MagW-1:0] magnitude(diff_t value);
    logic signed [MagW-1:0] wide;
    wide = MagW'(value);
    return $unsigned((wide < 0) ? -wide : wide);
  endfunction

  function automatic logic [PowW:0] power(diff_t value_i, diff_t value_q);
    logic signed [PowW:0] square_i, square_q;
    square_i = (PowW + 1)'(value_i) * (PowW + 1)'(value_i);
    square_q = (PowW + 1)'(value_q) * (PowW + 1)'(value_q);
    return $unsigned(square_i + square_q);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) v3_q <= 1'b0;
    else v3_q <= v2_q;
  end

  always_ff @(posedge clk_i) begin
    if (v2_q) begin
      diff_i_q <= diff_i;
      diff_q_q <= diff_q;
      mag_q <= magnitude(diff_i) + magnitude(diff_q);
      pow_q <= power(diff_i, diff_q);
    end
  end

  // Short-window power and magnitude test (S3)
  logic v4_q, mag_hit_q;
  logic [PowW:0] pow_hist_q[PowWindow];
  logic [PowSumW-1:0] pow_sum_q;
  diff_t blank_in_i_q, blank_in_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v4_q <= 1'b0;
      pow_sum_q <= '0;
      for (int unsigned tap = 0; tap < PowWindow; tap++) pow_hist_q[tap] <= '0;
    end else begin
      v4_q <= v3_q;
      if (v3_q) begin
        pow_sum_q <= pow_sum_q + PowSumW'(pow_q) - PowSumW'(pow_hist_q[PowWindow-1]);
        pow_hist_q[0] <= pow_q;
        for (int unsigned tap = 1; tap < PowWindow; tap++) pow_hist_q[tap] <= pow_hist_q[tap-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (v3_q) begin
      blank_in_i_q <= diff_i_q;
      blank_in_q_q <= diff_q_q;
      mag_hit_q <= mag_en_q && (mag_q > mag_thr_q);
    end
  end

  // Blanking decision, hold-off and count (S4)
  logic v5_q, trigger, blank;
  logic [HoldW-1:0] hold_q;
  logic [RegDataW-1:0] blank_count_q;
  diff_t blank_out_i_q, blank_out_q_q;

  assign trigger = mag_hit_q || (pow_en_q && (pow_sum_q > pow_thr_q));
  assign blank   = blank_en && (trigger || hold_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v5_q <= 1'b0;
      hold_q <= '0;
      blank_count_q <= '0;
    end else begin
      v5_q <= v4_q;
      if (!blank_en) hold_q <= '0;
      else if (v4_q && trigger) hold_q <= hold_len_q;
      else if (v4_q && hold_q != '0) hold_q <= hold_q - 1'b1;
      if (count_clear) blank_count_q <= RegDataW'(v4_q && blank);
      else if (v4_q && blank && blank_count_q != '1) blank_count_q <= blank_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v4_q) begin
      blank_out_i_q <= blank ? diff_t'(0) : blank_in_i_q;
      blank_out_q_q <= blank ? diff_t'(0) : blank_in_q_q;
    end
  end

  // Notch filters
  logic notch_valid;
  diff_t notch_out_i, notch_out_q;
  logic notch_access;
  logic notch_error;
  logic [RegDataW-1:0] notch_rdata;

  assign notch_access = access && (offset >= NotchBase) &&
      (offset < NotchBase + 11'(NotchFilters) * NotchStride);

  if (HasNotch) begin : g_notch
    notch_sample_t notch_in, notch_out;

    assign notch_in = '{re: blank_out_i_q, im: blank_out_q_q};
    assign notch_out_i = notch_out.re;
    assign notch_out_q = notch_out.im;

    lgn_notch_pair u_notch_pair (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .valid_next_i(v4_q),
        .valid_i     (v5_q),
        .x_i         (notch_in),
        .valid_o     (notch_valid),
        .out_o       (notch_out),
        .event_o     (notch_event_o),
        .access_i    (notch_access),
        .write_i     (reg_req_i.write),
        .offset_i    (offset[5:0]),
        .wdata_i     (reg_req_i.wdata),
        .error_o     (notch_error),
        .rdata_o     (notch_rdata)
    );
  end else begin : g_no_notch
    assign notch_valid   = v5_q;
    assign notch_out_i   = blank_out_i_q;
    assign notch_out_q   = blank_out_q_q;
    assign notch_event_o = 1'b0;
    assign notch_error   = 1'b1;
    assign notch_rdata   = '0;
  end

  // Re-quantization by the gain (S5)
  localparam int unsigned ProdW = DiffW + GainW + 1;
  localparam int unsigned QuantShift = 8;

  function automatic logic signed [SampleW-1:0] requantize(diff_t value, logic [GainW-1:0] gain);
    logic signed [ProdW-1:0] product, rounded;
    product = ProdW'(value) * ProdW'($signed({1'b0, gain}));
    rounded = (product + ProdW'(2 ** (QuantShift - 1))) >>> QuantShift;
    if (rounded > ProdW'(2 ** (SampleW - 1) - 1)) return SampleW'(2 ** (SampleW - 1) - 1);
    if (rounded < -ProdW'(2 ** (SampleW - 1))) return SampleW'(-(2 ** (SampleW - 1)));
    return SampleW'(rounded);
  endfunction

  logic valid_q;
  iq4_t sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= notch_valid;
  end

  always_ff @(posedge clk_i) begin
    if (notch_valid) begin
      sample_q.i <= requantize(notch_out_i, gain_q);
      sample_q.q <= requantize(notch_out_q, gain_q);
    end
  end

  assign valid_o  = valid_q;
  assign sample_o = sample_q;

  // AGC statistics of the raw sample (beside S1)
  logic [AgcCountW-1:0] hist_work_q[AgcBins], hist_q[AgcBins];
  logic [AgcCountW-1:0] above_work_q, above_q;
  logic [AgcWindowW-1:0] agc_count_q;
  logic [  RegDataW-1:0] agc_seq_q;
  logic [RawMagW-1:0] raw_mag_i, raw_mag_q;
  logic [$clog2(AgcBins)-1:0] bin_i, bin_q;
  logic agc_sample, agc_window_end;

  function automatic logic [RawMagW-1:0] raw_magnitude(logic signed [SampleW-1:0] x);
    logic signed [RawMagW-1:0] wide;
    wide = RawMagW'(x);
    return $unsigned((wide < 0) ? -wide : wide);
  endfunction

  assign raw_mag_i = raw_magnitude(raw_q.i);
  assign raw_mag_q = raw_magnitude(raw_q.q);
  assign bin_i = (raw_mag_i >= RawMagW'(AgcBins)) ? '1 : raw_mag_i[$clog2(AgcBins)-1:0];
  assign bin_q = (raw_mag_q >= RawMagW'(AgcBins)) ? '1 : raw_mag_q[$clog2(AgcBins)-1:0];
  assign agc_sample = v1_q && (agc_window_q != '0) && !agc_restart;
  assign agc_window_end = agc_sample && (agc_count_q + 1'b1 == agc_window_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bin = 0; bin < AgcBins; bin++) begin
        hist_work_q[bin] <= '0;
        hist_q[bin] <= '0;
      end
      above_work_q <= '0;
      above_q <= '0;
      agc_count_q <= '0;
      agc_seq_q <= '0;
    end else if (agc_restart) begin
      for (int unsigned bin = 0; bin < AgcBins; bin++) hist_work_q[bin] <= '0;
      above_work_q <= '0;
      agc_count_q  <= '0;
    end else if (agc_sample) begin
      logic [AgcCountW-1:0] above_next;
      above_next = above_work_q + AgcCountW'(raw_mag_i >= RawMagW'(agc_thresh_q))
          + AgcCountW'(raw_mag_q >= RawMagW'(agc_thresh_q));
      for (int unsigned bin = 0; bin < AgcBins; bin++) begin
        logic [AgcCountW-1:0] bin_next;
        bin_next = hist_work_q[bin] + AgcCountW'(bin_i == bin[$clog2(AgcBins)-1:0]) +
            AgcCountW'(bin_q == bin[$clog2(AgcBins)-1:0]);
        if (agc_window_end) begin
          hist_q[bin] <= bin_next;
          hist_work_q[bin] <= '0;
        end else begin
          hist_work_q[bin] <= bin_next;
        end
      end
      if (agc_window_end) begin
        above_q <= above_next;
        above_work_q <= '0;
        agc_count_q <= '0;
        agc_seq_q <= agc_seq_q + 1'b1;
      end else begin
        above_work_q <= above_next;
        agc_count_q  <= agc_count_q + 1'b1;
      end
    end
  end

  // Register read and response
  logic [$clog2(AgcBins)-1:0] hist_index;

  assign hist_index = $clog2(AgcBins)'((offset - OffAgcHist) >> 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (access) begin
        rsp_q.ready <= 1'b1;
        case (offset)
          OffCtrl: rsp_q.rdata <= RegDataW'({pow_en_q, mag_en_q, dc_en_q});
          OffDcShift: rsp_q.rdata <= RegDataW'(dc_shift_q);
          OffGain: rsp_q.rdata <= RegDataW'(gain_q);
          OffBlankMag: rsp_q.rdata <= RegDataW'(mag_thr_q);
          OffBlankPow: rsp_q.rdata <= RegDataW'(pow_thr_q);
          OffBlankHold: rsp_q.rdata <= RegDataW'(hold_len_q);
          OffBlankCount: rsp_q.rdata <= blank_count_q;
          OffAgcWindow: rsp_q.rdata <= RegDataW'(agc_window_q);
          OffAgcThresh: rsp_q.rdata <= RegDataW'(agc_thresh_q);
          OffAgcSeq: rsp_q.error <= reg_req_i.write;
          OffAgcAbove: rsp_q.error <= reg_req_i.write;
          OffDcEstI, OffDcEstQ: rsp_q.error <= reg_req_i.write;
          default: begin
            if (offset >= OffAgcHist && offset < OffAgcHist + 11'(4 * AgcBins)) begin
              rsp_q.error <= reg_req_i.write;
            end else if (notch_access) begin
              rsp_q.error <= notch_error;
              rsp_q.rdata <= notch_rdata;
            end else begin
              rsp_q.error <= 1'b1;
            end
          end
        endcase
        if (!reg_req_i.write) begin
          case (offset)
            OffAgcSeq:   rsp_q.rdata <= agc_seq_q;
            OffAgcAbove: rsp_q.rdata <= RegDataW'(above_q);
            OffDcEstI:   rsp_q.rdata <= $unsigned(RegDataW'(dc_i_q));
            OffDcEstQ:   rsp_q.rdata <= $unsigned(RegDataW'(dc_q_q));
            default: begin
              if (offset >= OffAgcHist && offset < OffAgcHist + 11'(4 * AgcBins)) begin
                rsp_q.rdata <= RegDataW'(hist_q[hist_index]);
              end
            end
          endcase
        end
        if (reg_req_i.write) rsp_q.rdata <= '0;
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // Assertions
`ifndef SYNTHESIS
  // A strobe in the cycle where reset ends finds the chain still in reset, while the
  // assertion's disable already sees reset released, so strobes count from one cycle later
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end
`endif

  `LGN_ASSERT(a_latency, strobe_i && live_q |-> ##Latency valid_o)
  `LGN_ASSERT(a_dc_range, dc_i_q >= DcMin && dc_i_q <= DcMax && dc_q_q >= DcMin && dc_q_q <= DcMax)
  `LGN_ASSERT(a_pow_sum, pow_sum_q <= PowSumW'(PowWindow << (PowW - 1)))
  `LGN_ASSERT(a_rsp_one_cycle, reg_rsp_o.ready |=> !reg_rsp_o.ready)
  `LGN_ASSERT_KNOWN(a_out_known, valid_o)
  `LGN_ASSERT(a_sample_known, valid_o |-> !$isunknown(sample_o))
  `LGN_COVER(c_blank_hold, blank && !trigger)
  `LGN_COVER(c_agc_window, agc_window_end)

endmodule
