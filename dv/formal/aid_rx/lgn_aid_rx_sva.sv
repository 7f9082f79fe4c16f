// Properties of lgn_aid_rx for simulation, the same as those of the formal harness
module lgn_aid_rx_sva
  import lgn_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic [127:0]   s_axis_tdata_i,
    input logic           s_axis_tvalid_i,
    input logic           s_axis_tready_o,
    input logic           s_axis_tlast_i,
    input logic           aid_valid_o,
    input aid_req_t       aid_o,
    input logic           aid_ready_i,
    input reg_req_t       reg_req_i,
    input reg_rsp_t       reg_rsp_o
);

  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam logic [11:0] OffMalformedCount = 12'h00C;

  // Records seen on the stream
  logic beat, inside_q, record_end, well_formed, malformed;
  aid_req_t expected;

  assign beat = s_axis_tvalid_i && s_axis_tready_o;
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

  assign take = aid_valid_o && aid_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) level_q <= '0;
    else level_q <= level_q + LevelW'(well_formed) - LevelW'(take);
  end

  // Tracked record, the next one taken whenever none is tracked
  logic tracked_q;
  aid_req_t tracked_record_q;
  logic [LevelW-1:0] ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      tracked_record_q <= '0;
      ahead_q <= '0;
    end else if (!tracked_q) begin
      if (well_formed) begin
        tracked_q <= 1'b1;
        tracked_record_q <= expected;
        ahead_q <= level_q - LevelW'(take);
      end
    end else if (take) begin
      if (ahead_q == '0) tracked_q <= 1'b0;
      else ahead_q <= ahead_q - 1'b1;
    end
  end

  // Malformed records counted, cleared by a write and saturating
  logic access, clear;
  logic [15:0] dropped_q, read_expected_q;
  logic read_pending_q;

  assign access = reg_req_i.valid && !reg_rsp_o.ready;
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

  // Properties. A reset that is low from time zero has no falling edge, so
  // tready is checked from the second clock edge of a reset.
  p_ready_reset: assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !s_axis_tready_o);
  p_ready_full: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 level_q == LevelW'(Depth) |-> !s_axis_tready_o);
  p_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            aid_valid_o == (level_q != '0));
  p_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            tracked_q && ahead_q == '0 |-> aid_valid_o && aid_o == tracked_record_q);
  p_ahead: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            tracked_q |-> ahead_q < level_q);
  p_dropped: assert property (@(posedge clk_i) disable iff (!rst_ni)
                              read_pending_q |-> reg_rsp_o.ready && !reg_rsp_o.error &&
                              reg_rsp_o.rdata == 32'(read_expected_q));

endmodule

bind lgn_aid_rx lgn_aid_rx_sva #(
    .Depth(Depth)
) u_aid_rx_sva (.*);
