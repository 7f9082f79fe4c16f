// Peak and second peak. The cells of a bin arrive in order, one per cycle, so
// the second peak is found without storing the bin: we keep the largest cell
// seen up to three cells back (from cell 0, 1 and 2, for the wrap), and a new
// peak takes its second peak from there, after which only cells more than one
// chip on can replace it. At the end of each bin its peak competes with the
// best one so far, and the last bin ends with the ratio test.
`include "lgn_assert.svh"

module lgn_acq_peak
  import lgn_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Only the code length, the ratio and the bin frequencies are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input search_cfg_t cfg_i,
    input ring_ctl_t   cell_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NcW-1:0] cell_value_i,

    output logic        done_o,
    output acq_result_t result_o
);

  typedef struct packed {
    logic have;
    logic [NcW-1:0] value;
    logic [CellW-1:0] position;
  } cand_t;

  localparam int unsigned Back = 3;

  logic [CellW-1:0] cells;

  assign cells = {cfg_i.code_len, 1'b0};

  // Cell number and range
  cell_t in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
    end else begin
      in_q.valid <= cell_ctl_i.shift && !clear_i;
      in_q.in_range <= {cell_ctl_i.block, cell_ctl_i.lane} < cells;
      in_q.value <= cell_value_i;
      in_q.position <= {cell_ctl_i.block, cell_ctl_i.lane};
      in_q.bin <= cell_ctl_i.bin;
      in_q.bin_start <= cell_ctl_i.bin_start;
      in_q.bin_end <= cell_ctl_i.bin_end;
      in_q.final_cell <= cell_ctl_i.final_cell;
    end
  end

  // Bin state, taken as empty on the first cell of a bin
  cand_t peak_q, second_q;
  cand_t [Back-1:0] early_q, back_q;
  cand_t peak_in, second_in;
  cand_t [Back-1:0] early_in, back_in, early_new;
  cand_t peak_d, second_d, current, candidate;
  cand_t [Back-1:0] back_d;
  logic new_peak, far;
  logic [CellW:0] wrap_low;
  logic [1:0] low;

  always_comb begin
    peak_in = in_q.bin_start ? '0 : peak_q;
    second_in = in_q.bin_start ? '0 : second_q;
    for (int unsigned x = 0; x < Back; x++) begin
      early_in[x] = in_q.bin_start ? '0 : early_q[x];
      back_in[x]  = in_q.bin_start ? '0 : back_q[x];
    end

    current = '{have: 1'b1, value: in_q.value, position: in_q.position};
    candidate = back_in[Back-1];

    // Largest cell from 0, 1 and 2 up to three cells back
    for (int unsigned x = 0; x < Back; x++) begin
      early_new[x] = early_in[x];
      if (candidate.have && 32'(candidate.position) >= x
          && (!early_in[x].have || candidate.value > early_in[x].value)) begin
        early_new[x] = candidate;
      end
    end

    // Near the end of the bin cells 0 and 1 lie within one chip of the peak
    wrap_low = {1'b0, in_q.position} + (CellW + 1)'(Back);
    low = (wrap_low > {1'b0, cells}) ? 2'(wrap_low - {1'b0, cells}) : 2'd0;

    new_peak = !peak_in.have || in_q.value > peak_in.value;
    far = {1'b0, in_q.position} >= {1'b0, peak_in.position} + (CellW + 1)'(Back)
        && wrap_low <= {1'b0, peak_in.position} + {1'b0, cells};

    peak_d = peak_in;
    second_d = second_in;
    if (new_peak) begin
      peak_d = current;
      case (low)
        2'd1: second_d = early_new[1];
        2'd2: second_d = early_new[2];
        default: second_d = early_new[0];
      endcase
    end else if (far && (!second_in.have || in_q.value > second_in.value)) begin
      second_d = current;
    end
    back_d[0] = current;
    for (int unsigned x = 1; x < Back; x++) back_d[x] = back_in[x-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_q <= '0;
      second_q <= '0;
      early_q <= '0;
      back_q <= '0;
    end else if (in_q.valid && in_q.in_range) begin
      peak_q <= peak_d;
      second_q <= second_d;
      early_q <= early_new;
      back_q <= back_d;
    end
  end

  // Bin result against the best bin so far
  logic fold_q, final_q, fold_done_q;
  logic have_best_q;
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t best_peak_q, best_second_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BinW-1:0] bin_q, best_bin_q;
  logic bin_wins;

  assign bin_wins = !have_best_q || peak_q.value > best_peak_q.value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_q <= 1'b0;
      final_q <= 1'b0;
      fold_done_q <= 1'b0;
      bin_q <= '0;
      have_best_q <= 1'b0;
      best_peak_q <= '0;
      best_second_q <= '0;
      best_bin_q <= '0;
    end else if (clear_i) begin
      fold_q <= 1'b0;
      final_q <= 1'b0;
      fold_done_q <= 1'b0;
      have_best_q <= 1'b0;
    end else begin
      fold_q <= in_q.valid && in_q.bin_end;
      final_q <= in_q.valid && in_q.final_cell;
      bin_q <= in_q.bin;
      fold_done_q <= fold_q && final_q;
      if (fold_q && bin_wins) begin
        have_best_q <= 1'b1;
        best_peak_q <= peak_q;
        best_second_q <= second_q;
        best_bin_q <= bin_q;
      end
    end
  end

  // Frequency of the bin being searched, stepped at every bin end
  logic signed [DoppW-1:0] bin_freq_q, best_freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_freq_q  <= '0;
      best_freq_q <= '0;
    end else if (clear_i) begin
      bin_freq_q <= cfg_i.dopp_start;
    end else if (fold_q) begin
      bin_freq_q <= bin_freq_q + cfg_i.dopp_step;
      if (bin_wins) best_freq_q <= bin_freq_q;
    end
  end

  // Ratio test
  logic [NcW+RatioW-1:0] scaled_second_q;
  logic ratio_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_valid_q <= 1'b0;
      done_o <= 1'b0;
      result_o <= '0;
      scaled_second_q <= '0;
    end else if (clear_i) begin
      ratio_valid_q <= 1'b0;
      done_o <= 1'b0;
    end else begin
      ratio_valid_q <= fold_done_q;
      scaled_second_q <= (NcW + RatioW)'(best_second_q.value) * (NcW + RatioW)'(cfg_i.ratio);
      done_o <= ratio_valid_q;
      if (ratio_valid_q) begin
        result_o.peak <= best_peak_q.value;
        result_o.peak_cell <= best_peak_q.position;
        result_o.peak_bin <= best_bin_q;
        result_o.peak_freq <= best_freq_q;
        result_o.second <= best_second_q.value;
        result_o.second_cell <= best_second_q.position;
        result_o.pass <= (NcW + RatioW)'({best_peak_q.value, 4'd0}) > scaled_second_q;
      end
    end
  end

  // Assertions
  `LGN_ASSERT(a_cells_in_order,
              in_q.valid && in_q.in_range && !in_q.bin_start |-> in_q.position == $past(
                  in_q.position
              ) + 1'b1 || !$past(
                  in_q.valid
              ))
  `LGN_ASSERT(a_second_far, fold_q |-> !second_q.have || second_q.position != peak_q.position)
  `LGN_ASSERT_NEVER(a_fold_overlap, fold_q && in_q.valid)
  `LGN_COVER(c_second_from_early, in_q.valid && in_q.in_range && new_peak && low != 2'd0)

endmodule
