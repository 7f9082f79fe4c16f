// Record FIFO of the compact build, in place of the DMA ring writer. We take one
// record at a time from the record builder, gather its sixteen 64-bit beats into
// 256-bit lines and write each line to a 64-record RAM, or drop the record and flag
// an overrun when all 64 slots are held. The host reads the head record a 32-bit
// word at a time through FIFO_DATA, from a line register that is refilled from the
// RAM every eight words, and the record's slot is freed by the read of its last word.
`include "lgn_assert.svh"

module lgn_record_fifo
  import lgn_pkg::*;
  import lgn_meas_pkg::*;
#(
    parameter int unsigned Records = FifoRecords
) (
    input logic clk_i,
    input logic rst_ni,

    output logic run_o,

    input  logic                req_valid_i,
    output logic                take_o,
    output logic                drop_o,
    input  logic                beat_valid_i,
    input  logic [AxiDataW-1:0] beat_data_i,
    input  logic                beat_last_i,
    output logic                beat_ready_o,

    // Register accesses to the FIFO offsets of region 0x02000
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output logic meas_record_o,
    output logic overrun_o
);

  localparam int unsigned RecordSlotW = $clog2(Records);
  localparam int unsigned RamDepth = Records * LinesPerRecord;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned WordsPerRecord = RecordBytes / 4;
  localparam int unsigned WordW = $clog2(WordsPerRecord);
  localparam int unsigned LineWords = LineW / RegDataW;
  localparam int unsigned LineWordW = $clog2(LineWords);
  localparam logic [$clog2(AxiDataW)-1:0] BeatZeros = '0;
  localparam logic [$clog2(RegDataW)-1:0] WordZeros = '0;

  // Registers
  logic enable_q, overrun_flag_q;
  logic [DropCountW-1:0] drop_count_q;

  // Record slots
  logic [ RecordSlotW:0] count_q;
  logic [RecordSlotW-1:0] write_slot_q, read_slot_q;
  logic writing_q, writing_meas_q;
  logic [BeatW-1:0] beat_q;
  logic [LineW-AxiDataW-1:0] gather_q;
  logic line_pending_q, line_last_q, line_meas_q;
  logic [LineW-1:0] line_q;
  logic [RamAddrW-1:0] line_addr_q;
  logic full, offer, push, commit;

  // Read side
  logic data_access, data_read, data_empty;
  logic [WordW-1:0] word_q;
  logic line_valid_q, fetch_q;
  logic fetch, word_done, record_done;
  logic [LineW-1:0] ram_rdata, read_line_q;
  logic [RegDataW-1:0] word_data;

  // Register access
  reg_rsp_t rsp_q;
  logic accept, status_clear, count_clear;
  logic [11:0] offset;
  logic [RegDataW-1:0] rdata;
  logic error;

  assign full = (count_q == (RecordSlotW + 1)'(Records));
  // No offer while the last line of a record waits, so that the count is current
  assign offer = req_valid_i && enable_q && !writing_q && !line_pending_q;
  assign take_o = offer && !full;
  assign drop_o = offer && full;
  assign run_o = enable_q;
  assign beat_ready_o = writing_q;
  assign push = beat_valid_i && writing_q;
  assign commit = line_pending_q && line_last_q;

  // Write side: four beats make a line, written in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q <= 1'b0;
      writing_meas_q <= 1'b0;
      beat_q <= '0;
      gather_q <= '0;
      line_pending_q <= 1'b0;
      line_last_q <= 1'b0;
      line_meas_q <= 1'b0;
      line_q <= '0;
      line_addr_q <= '0;
      write_slot_q <= '0;
    end else begin
      line_pending_q <= 1'b0;
      if (take_o) begin
        writing_q <= 1'b1;
        beat_q <= '0;
      end
      if (push) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q[WordSelW-1:0] != '1)
          gather_q[{beat_q[WordSelW-1:0], BeatZeros}+:AxiDataW] <= beat_data_i;
        if (beat_q == '0) writing_meas_q <= (beat_data_i[7:0] == KindMeas);
        if (beat_q[WordSelW-1:0] == '1) begin
          line_pending_q <= 1'b1;
          line_last_q <= beat_last_i;
          line_meas_q <= writing_meas_q;
          line_q <= {beat_data_i, gather_q};
          line_addr_q <= {write_slot_q, beat_q[BeatW-1:WordSelW]};
        end
        if (beat_last_i) begin
          writing_q <= 1'b0;
          write_slot_q <= write_slot_q + 1'b1;
        end
      end
    end
  end

  // Read side
  assign data_access = reg_req_i.valid && !rsp_q.ready && (reg_req_i.addr[11:0] == RegFifoData);
  assign data_empty = (count_q == '0);
  assign data_read = data_access && !reg_req_i.write && !data_empty;

  // The RAM read for a new line waits for cycles without a line write
  assign fetch = data_read && !line_valid_q && !fetch_q && !line_pending_q;
  assign word_done = data_read && line_valid_q;
  assign record_done = word_done && (word_q == '1);
  assign word_data = read_line_q[{word_q[LineWordW-1:0], WordZeros}+:RegDataW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      line_valid_q <= 1'b0;
      fetch_q <= 1'b0;
      read_line_q <= '0;
      read_slot_q <= '0;
    end else begin
      fetch_q <= fetch;
      if (fetch_q) begin
        read_line_q  <= ram_rdata;
        line_valid_q <= 1'b1;
      end
      if (word_done) begin
        word_q <= word_q + 1'b1;
        if (word_q[LineWordW-1:0] == '1) line_valid_q <= 1'b0;
        if (record_done) read_slot_q <= read_slot_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_q <= '0;
    else count_q <= count_q + (RecordSlotW + 1)'(commit) - (RecordSlotW + 1)'(record_done);
  end

  lgn_ram_sp #(
      .Depth(RamDepth),
      .Width(LineW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (line_pending_q || fetch),
      .we_i   (line_pending_q),
      .addr_i (line_pending_q ? line_addr_q : {read_slot_q, word_q[WordW-1:LineWordW]}),
      .wdata_i(line_q),
      .rdata_o(ram_rdata)
  );

  // Register access: FIFO_DATA may wait for its line, the others answer at once

  assign offset = reg_req_i.addr[11:0];
  assign accept = reg_req_i.valid && !rsp_q.ready && (!data_read || word_done);
  assign status_clear = accept && reg_req_i.write && (offset == RegFifoStatus) && reg_req_i.wdata[16];
  assign count_clear = accept && reg_req_i.write && (offset == RegFifoDropCount);

  always_comb begin
    rdata = '0;
    error = 1'b0;
    case (offset)
      RegFifoCtrl: rdata[0] = enable_q;
      RegFifoStatus: begin
        rdata[RecordSlotW:0] = count_q;
        rdata[8+:WordW] = word_q;
        rdata[16] = overrun_flag_q;
      end
      RegFifoData: begin
        rdata = word_data;
        error = reg_req_i.write || data_empty;
      end
      RegFifoDropCount: rdata = RegDataW'(drop_count_q);
      default: error = 1'b1;
    endcase
    if (reg_req_i.write || error) rdata = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      overrun_flag_q <= 1'b0;
      drop_count_q <= '0;
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= accept;
      rsp_q.error <= accept && error;
      rsp_q.rdata <= accept ? rdata : '0;
      if (accept && reg_req_i.write && (offset == RegFifoCtrl)) enable_q <= reg_req_i.wdata[0];
      if (drop_o) overrun_flag_q <= 1'b1;
      else if (status_clear) overrun_flag_q <= 1'b0;
      if (count_clear) drop_count_q <= DropCountW'(drop_o);
      else if (drop_o && (drop_count_q != '1)) drop_count_q <= drop_count_q + 1'b1;
    end
  end

  assign reg_rsp_o = rsp_q;
  assign meas_record_o = commit && line_meas_q;
  assign overrun_o = drop_o;

  // Assertions
  `LGN_ASSERT(a_count_bound, count_q <= (RecordSlotW + 1)'(Records))
  `LGN_ASSERT_NEVER(a_read_empty, record_done && data_empty)
  `LGN_ASSERT_NEVER(a_commit_and_take_full, commit && (count_q == (RecordSlotW + 1)'(Records)))
  `LGN_ASSERT(a_beats_in_record, beat_valid_i && writing_q |-> (beat_last_i == (beat_q == '1)))
  `LGN_ASSERT(a_rsp_one_cycle, rsp_q.ready |=> !rsp_q.ready)
  `LGN_ASSERT_KNOWN(a_flow_known, {take_o, drop_o, beat_ready_o, rsp_q.ready})
  `LGN_COVER(c_full, full && offer)
  `LGN_COVER(c_read_during_write, data_access && writing_q)

endmodule
