// Formal harness of lgn_aid_rx
module lgn_aid_rx_formal
  import lgn_pkg::*;
#(
    parameter int unsigned Depth = 2
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic [127:0]   s_axis_tdata_i,
    input logic           s_axis_tvalid_i,
    input logic           s_axis_tlast_i,
    input logic           aid_ready_i,
    input logic           accept_i,
    input logic           idle_drop_i,
    input reg_req_t       reg_req_i,
    input logic           mark_i
);

  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam logic [11:0] OffMalformedCount = 12'h00C;

  logic tready;
  logic aid_valid;
  aid_req_t aid;
  reg_rsp_t reg_rsp;

  lgn_aid_rx #(
      .Depth(Depth)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(tready),
      .s_axis_tlast_i (s_axis_tlast_i),
      .aid_valid_o    (aid_valid),
      .aid_o          (aid),
      .aid_ready_i    (aid_ready_i),
      .accept_i       (accept_i),
      .idle_drop_i    (idle_drop_i),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // Stream source holds a beat until it is taken
  logic held_q;
  logic [128:0] held_beat_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_beat_q <= '0;
    end else begin
      held_q <= s_axis_tvalid_i && !tready;
      held_beat_q <= {s_axis_tlast_i, s_axis_tdata_i};
    end
  end
  always_comb begin
    if (rst_ni && held_q) begin
      assume (s_axis_tvalid_i);
      assume ({s_axis_tlast_i, s_axis_tdata_i} == held_beat_q);
    end
    assume (!(accept_i && idle_drop_i));
  end

  // Records seen on the stream
  logic beat, inside_q, record_end, well_formed, malformed;
  aid_req_t expected;

  assign beat = s_axis_tvalid_i && tready;
  assign record_end = beat && s_axis_tlast_i;
  assign well_formed = record_end && !inside_q && !s_axis_tdata_i[7] &&
      s_axis_tdata_i[127:96] == '0;
  assign malformed = record_end && !well_formed;

  assign expected.chan = s_axis_tdata_i[5:0];
  assign expected.terms.on = s_axis_tdata_i[6];
  assign expected.terms.freq = s_axis_tdata_i[47:8];
  assign expected.terms.rate = s_axis_tdata_i[79:48];
  assign expected.jerk = s_axis_tdata_i[95:80];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) inside_q <= 1'b0;
    else if (beat) inside_q <= !s_axis_tlast_i;
  end

  // Records held, from the ports
  logic take;
  logic [LevelW-1:0] level_q;

  assign take = aid_valid && aid_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) level_q <= '0;
    else level_q <= level_q + LevelW'(well_formed) - LevelW'(take);
  end

  // One tracked record
  logic tracked_q, done_q;
  aid_req_t tracked_record_q;
  logic [LevelW-1:0] ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      done_q <= 1'b0;
      tracked_record_q <= '0;
      ahead_q <= '0;
    end else if (!tracked_q && !done_q) begin
      if (well_formed && mark_i) begin
        tracked_q <= 1'b1;
        tracked_record_q <= expected;
        ahead_q <= level_q - LevelW'(take);
      end
    end else if (tracked_q && take) begin
      if (ahead_q == '0) begin
        tracked_q <= 1'b0;
        done_q <= 1'b1;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Malformed records counted, cleared by a write and saturating
  logic access, clear;
  logic [15:0] dropped_q, read_expected_q;
  logic read_pending_q;

  assign access = reg_req_i.valid && !reg_rsp.ready;
  assign clear = access && reg_req_i.write && reg_req_i.addr[11:0] == OffMalformedCount;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
      read_expected_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (clear) dropped_q <= 16'(malformed);
      else if (malformed && dropped_q != '1) dropped_q <= dropped_q + 1'b1;
      read_pending_q <= access && !reg_req_i.write && reg_req_i.addr[11:0] == OffMalformedCount;
      read_expected_q <= dropped_q;
    end
  end

  // Properties
  always_comb begin
    if (!rst_ni) begin
      p_ready_reset: assert (!tready);
    end else if (!init_q) begin
      p_ready_full: assert (!(level_q == LevelW'(Depth) && tready));
      p_valid: assert (aid_valid == (level_q != '0));
      p_order: assert (!(tracked_q && ahead_q == '0) || (aid_valid && aid == tracked_record_q));
      p_ahead: assert (!tracked_q || ahead_q < level_q);
      p_dropped: assert (!read_pending_q ||
                         (reg_rsp.ready && !reg_rsp.error && reg_rsp.rdata == 32'(read_expected_q)));
    end
  end

endmodule
