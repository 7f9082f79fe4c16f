// AXI4-Stream aiding slave of the full build. Every well-formed one-beat record goes
// into an eight-record FIFO, from which channel control takes one record at a time. A
// record of several beats or with a reserved bit set is taken and dropped, and counted.
// We also keep the aiding counters and answer the aiding register region.
`include "lgn_assert.svh"

module lgn_aid_rx
  import lgn_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [127:0] s_axis_tdata_i,
    input  logic         s_axis_tvalid_i,
    output logic         s_axis_tready_o,
    input  logic         s_axis_tlast_i,

    output logic     aid_valid_o,
    output aid_req_t aid_o,
    input  logic     aid_ready_i,

    // Decisions of channel control, one cycle each
    input logic accept_i,
    input logic idle_drop_i,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o
);

  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam int unsigned CounterW = 16;

  // Register offsets
  localparam logic [11:0] OffStatus = 12'h000;
  localparam logic [11:0] OffAcceptCount = 12'h004;
  localparam logic [11:0] OffIdleCount = 12'h008;
  localparam logic [11:0] OffMalformedCount = 12'h00C;

  typedef enum int unsigned {
    CountAccept = 0,
    CountIdle = 1,
    CountMalformed = 2
  } aid_count_e;

  localparam int unsigned NumCounts = 3;

  // Stream
  logic ready_q;
  logic in_record_q;
  logic beat;
  logic reserved_set;
  logic record_end;
  logic malformed;
  logic push;
  aid_req_t record;

  // FIFO
  logic pop;
  logic empty;
  logic full;
  logic unused_overflow;
  logic [LevelW-1:0] level;
  logic [LevelW-1:0] level_next;

  // Registers
  logic [NumCounts-1:0][CounterW-1:0] count_q;
  logic [NumCounts-1:0] count_inc;
  logic [NumCounts-1:0] count_clear;
  logic access;
  logic [11:0] offset;
  logic [RegDataW-1:0] read_data;
  logic read_error;
  reg_rsp_t rsp_q;
  logic unused_req;

  // Record parsing
  assign beat = s_axis_tvalid_i && ready_q;
  assign reserved_set = s_axis_tdata_i[7] || (s_axis_tdata_i[127:96] != '0);
  assign record_end = beat && s_axis_tlast_i;
  assign malformed = record_end && (in_record_q || reserved_set);
  assign push = record_end && !in_record_q && !reserved_set;

  assign record.chan = s_axis_tdata_i[5:0];
  assign record.terms.on = s_axis_tdata_i[6];
  assign record.terms.freq = $signed(s_axis_tdata_i[8+:AidFreqW]);
  assign record.terms.rate = $signed(s_axis_tdata_i[48+:AidRateW]);
  assign record.jerk = s_axis_tdata_i[80+:AidJerkW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_record_q <= 1'b0;
    end else if (beat) begin
      in_record_q <= !s_axis_tlast_i;
    end
  end

  // Record FIFO. tready follows the level of the next cycle, so it is low exactly while
  // the FIFO is full.
  assign pop = aid_ready_i && !empty;
  assign level_next = level + LevelW'(push) - LevelW'(pop);

  lgn_fifo #(
      .Width($bits(aid_req_t)),
      .Depth(Depth)
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (push),
      .data_i    (record),
      .pop_i     (pop),
      .data_o    (aid_o),
      .empty_o   (empty),
      .full_o    (full),
      .overflow_o(unused_overflow),
      .count_o   (level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= (level_next != LevelW'(Depth));
    end
  end

  assign s_axis_tready_o = ready_q;
  assign aid_valid_o = !empty;

  // Counters saturate; an event in the clearing cycle is kept
  assign access = reg_req_i.valid && !rsp_q.ready;
  assign unused_req = ^{reg_req_i.addr[RegAddrW-1:12], reg_req_i.wdata};
  assign offset = reg_req_i.addr[11:0];
  assign count_inc = {malformed, idle_drop_i, accept_i};

  always_comb begin
    for (int unsigned k = 0; k < NumCounts; k++) begin
      count_clear[k] = access && reg_req_i.write && (offset == OffAcceptCount + 12'(4 * k));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumCounts; k++) begin
        if (count_clear[k]) count_q[k] <= CounterW'(count_inc[k]);
        else if (count_inc[k] && count_q[k] != '1) count_q[k] <= count_q[k] + 1'b1;
      end
    end
  end

  // Register answer, one cycle after the request
  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    case (offset)
      OffStatus: begin
        read_data[LevelW-1:0] = level;
        read_data[8] = full;
        read_error = reg_req_i.write;
      end
      OffAcceptCount: read_data = 32'(count_q[CountAccept]);
      OffIdleCount: read_data = 32'(count_q[CountIdle]);
      OffMalformedCount: read_data = 32'(count_q[CountMalformed]);
      default: read_error = 1'b1;
    endcase
    if (read_error || reg_req_i.write) read_data = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= access;
      rsp_q.error <= access && read_error;
      rsp_q.rdata <= access ? read_data : '0;
    end
  end

  assign reg_rsp_o = rsp_q;

  `LGN_ASSERT_STABLE(a_beat_stable, s_axis_tvalid_i, s_axis_tready_o,
                     {s_axis_tdata_i, s_axis_tlast_i})
  `LGN_ASSERT_STABLE(a_aid_stable, aid_valid_o, aid_ready_i, aid_o)
  `LGN_ASSERT(a_ready_not_full, s_axis_tready_o |-> !full)
  `LGN_ASSERT(a_push_room, push |-> !full)
  `LGN_ASSERT(a_level_range, level <= LevelW'(Depth))
  `LGN_ASSERT(a_one_decision, !(accept_i && idle_drop_i))
  `LGN_ASSERT(a_rsp_requested, reg_rsp_o.ready |-> reg_req_i.valid)
  `LGN_ASSERT_KNOWN(a_stream_known, {s_axis_tvalid_i, aid_ready_i, accept_i, idle_drop_i})

endmodule
