// Record builder. After each measurement sample we walk the channels in
// order, copy the shadow of every running one into a candidate register and
// offer it to the ring writer as a measurement record. Dump records are
// stored a quarter per cycle in a 64-record buffer RAM as the dump arbiter
// presents them, and are offered whenever no measurement walk is open. One
// record at a time is streamed out as sixteen 64-bit beats.
`include "lgn_assert.svh"

module lgn_record_builder
  import lgn_pkg::*;
  import lgn_meas_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    parameter int unsigned WalkDelay   = 32
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          run_i,
    input  logic                                          meas_start_i,
    input  sample_index_t                                 meas_index_i,
    input  meas_shadow_t  [NumChannels-1:0]               shadow_i,
    input  logic                                          rec_valid_i,
    input  epoch_dump_t                                   dump_i,
    output logic                                          req_valid_o,
    input  logic                                          take_i,
    input  logic                                          drop_i,
    output logic                                          beat_valid_o,
    output logic          [   AxiDataW-1:0]               beat_data_o,
    output logic                                          beat_last_o,
    input  logic                                          beat_ready_i,
    output logic                                          busy_o,
    output logic                                          walk_done_o,
    output logic                                          meas_overrun_o,
    output logic                                          dump_drop_o,
    output logic          [     DumpRecW:0]               buffer_count_o
);

  localparam int unsigned DelayW = $clog2(WalkDelay + 1);
  localparam int unsigned RamDepth = DumpBufRecords * LinesPerRecord;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned BeatShift = $clog2(AxiDataW);
  localparam int unsigned LineShift = $clog2(LineW);

  // Walk state
  logic waiting_q, walk_active_q, walk_open_q, walk_taken_q;
  logic [DelayW-1:0] delay_q;
  chan_t chan_q;
  sample_index_t walk_index_q;
  logic cand_valid_q;
  meas_shadow_t cand_q;
  chan_t cand_chan_q;
  sample_index_t cand_index_q;
  logic walk_pending, cand_load, walk_restart;

  // The walk reads 2^ChanW shadows, zero past the last channel
  localparam int unsigned Slots = 2 ** ChanW;

  meas_shadow_t [Slots-1:0] shadow_all;

  for (genvar c = 0; c < Slots; c++) begin : g_shadow
    if (c < NumChannels) begin : g_channel
      assign shadow_all[c] = shadow_i[c];
    end else begin : g_none
      assign shadow_all[c] = '0;
    end
  end

  // Current record
  logic cur_meas_q, cur_dump_q;
  logic [BeatW-1:0] beat_q;
  logic [DumpRecW-1:0] cur_rec_q;
  logic [LineSelW:0] lines_read_q;
  logic line_valid_q;
  logic push, last_push, cur_idle;
  record_t cand_record;

  // Dump buffer
  logic [DumpRecW-1:0] wr_rec_q, rd_rec_q;
  logic [DumpRecW:0] committed_q;
  logic write_active_q;
  logic [LineSelW-1:0] write_line_q;
  logic rec_accept, ram_we, ram_read, buffer_full, free_head, commit;
  logic [LineSelW-1:0] write_line;
  logic [RamAddrW-1:0] ram_addr;
  logic [LineW-1:0] ram_wdata, ram_rdata;
  record_t dump_words;

  logic meas_req, dump_req, req_meas;

  // Measurement walk
  assign walk_pending = waiting_q || walk_active_q || cand_valid_q;
  assign walk_restart = meas_start_i && run_i;
  assign meas_overrun_o = walk_restart && walk_pending;
  assign cand_load = run_i && walk_active_q && !cand_valid_q && !cur_meas_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      walk_active_q <= 1'b0;
      walk_open_q <= 1'b0;
      walk_taken_q <= 1'b0;
      delay_q <= '0;
      chan_q <= '0;
      walk_index_q <= '0;
      cand_valid_q <= 1'b0;
      cand_q <= '0;
      cand_chan_q <= '0;
      cand_index_q <= '0;
    end else begin
      if (!run_i) begin
        waiting_q <= 1'b0;
        walk_active_q <= 1'b0;
        walk_open_q <= 1'b0;
        cand_valid_q <= 1'b0;
      end else if (walk_restart) begin
        // A new measurement abandons whatever is left of the previous walk
        waiting_q <= 1'b1;
        delay_q <= DelayW'(WalkDelay - 1);
        walk_active_q <= 1'b0;
        walk_open_q <= 1'b0;
        walk_taken_q <= 1'b0;
        cand_valid_q <= 1'b0;
      end else begin
        // Shadow settling delay
        if (waiting_q) begin
          if (delay_q == '0) begin
            waiting_q <= 1'b0;
            walk_active_q <= 1'b1;
            walk_open_q <= 1'b1;
            chan_q <= '0;
            walk_index_q <= meas_index_i;
          end else begin
            delay_q <= delay_q - 1'b1;
          end
        end

        // Candidate load and resolution
        if (cand_load) begin
          cand_valid_q <= 1'b1;
          cand_q <= shadow_all[chan_q];
          cand_chan_q <= chan_q;
          cand_index_q <= walk_index_q;
          chan_q <= chan_q + 1'b1;
          if (chan_q == ChanW'(NumChannels - 1)) walk_active_q <= 1'b0;
        end else if (cand_valid_q && (!cand_q.running || take_i || drop_i)) begin
          cand_valid_q <= 1'b0;
        end
        if (take_i && req_meas) walk_taken_q <= 1'b1;

        if (walk_open_q && !walk_active_q && !cand_valid_q && !waiting_q) walk_open_q <= 1'b0;
      end
    end
  end

  assign walk_done_o = run_i && !walk_restart && walk_open_q && !walk_active_q &&
                       !cand_valid_q && !waiting_q && walk_taken_q;

  // Record offer
  assign cur_idle = !cur_meas_q && !cur_dump_q;
  assign meas_req = cand_valid_q && cand_q.running && cur_idle;
  assign dump_req = !walk_pending && (committed_q != '0) && cur_idle;
  assign req_valid_o = run_i && (meas_req || dump_req);
  assign req_meas = meas_req;

  // Beat stream
  assign cand_record = build_meas_record(cand_q, cand_chan_q, cand_index_q);
  assign beat_valid_o = cur_meas_q || (cur_dump_q && line_valid_q);
  assign beat_data_o = cur_meas_q ? cand_record[{beat_q, {BeatShift{1'b0}}}+:AxiDataW] :
                                    ram_rdata[{beat_q[WordSelW-1:0], {BeatShift{1'b0}}}+:AxiDataW];
  assign beat_last_o = (beat_q == BeatW'(BeatsPerRecord - 1));
  assign push = beat_valid_o && beat_ready_i;
  assign last_push = push && beat_last_o;
  assign busy_o = !cur_idle;

  assign ram_read = cur_dump_q && (lines_read_q != (LineSelW + 1)'(LinesPerRecord)) && !ram_we &&
                    (!line_valid_q || (push && (beat_q[WordSelW-1:0] == '1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_meas_q <= 1'b0;
      cur_dump_q <= 1'b0;
      beat_q <= '0;
      cur_rec_q <= '0;
      lines_read_q <= '0;
      line_valid_q <= 1'b0;
    end else begin
      if (take_i) begin
        cur_meas_q <= req_meas;
        cur_dump_q <= !req_meas;
        cur_rec_q <= rd_rec_q;
        beat_q <= '0;
        lines_read_q <= '0;
        line_valid_q <= 1'b0;
      end else begin
        if (ram_read) lines_read_q <= lines_read_q + 1'b1;
        if (push) begin
          beat_q <= beat_q + 1'b1;
          if (beat_q[WordSelW-1:0] == '1) line_valid_q <= ram_read;
        end else if (ram_read) begin
          line_valid_q <= 1'b1;
        end
        if (last_push) begin
          cur_meas_q <= 1'b0;
          cur_dump_q <= 1'b0;
        end
      end
    end
  end

  // Dump buffer writes, one line per cycle for four cycles
  assign buffer_full = (committed_q == (DumpRecW + 1)'(DumpBufRecords));
  assign rec_accept = rec_valid_i && run_i && !buffer_full;
  assign dump_drop_o = rec_valid_i && run_i && buffer_full;
  assign ram_we = rec_accept || write_active_q;
  assign write_line = write_active_q ? write_line_q : '0;
  assign commit = write_active_q && (write_line_q == '1) && run_i;
  assign free_head = run_i && ((last_push && cur_dump_q) || (drop_i && !req_meas));
  assign dump_words = build_dump_record(dump_i);
  assign ram_wdata = dump_words[{write_line, {LineShift{1'b0}}}+:LineW];
  assign ram_addr = ram_we ? {wr_rec_q, write_line} : {cur_rec_q, lines_read_q[LineSelW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_active_q <= 1'b0;
      write_line_q <= '0;
      wr_rec_q <= '0;
      rd_rec_q <= '0;
      committed_q <= '0;
    end else begin
      if (rec_accept) begin
        write_active_q <= 1'b1;
        write_line_q   <= LineSelW'(1);
      end else if (write_active_q) begin
        write_line_q <= write_line_q + 1'b1;
        if (write_line_q == '1) write_active_q <= 1'b0;
      end

      if (!run_i) begin
        rd_rec_q <= wr_rec_q;
        committed_q <= '0;
      end else begin
        if (commit) wr_rec_q <= wr_rec_q + 1'b1;
        if (free_head) rd_rec_q <= rd_rec_q + 1'b1;
        committed_q <= committed_q + (DumpRecW + 1)'(commit) - (DumpRecW + 1)'(free_head);
      end
    end
  end

  lgn_ram_sp #(
      .Depth(RamDepth),
      .Width(LineW)
  ) u_buffer (
      .clk_i  (clk_i),
      .req_i  (ram_we || ram_read),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign buffer_count_o = committed_q;

  `LGN_ASSERT_NEVER(a_dump_spacing, rec_valid_i && write_active_q)
  `LGN_ASSERT(a_buffer_bound, committed_q <= (DumpRecW + 1)'(DumpBufRecords))
  `LGN_ASSERT_NEVER(a_buffer_overflow, commit && !free_head && buffer_full)
  `LGN_ASSERT_NEVER(a_take_and_drop, take_i && drop_i)
  `LGN_ASSERT(a_take_needs_offer, (take_i || drop_i) |-> req_valid_o)
  `LGN_ASSERT(a_beat_stable, beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_data_o))
  `LGN_ASSERT_NEVER(a_read_write_clash, ram_read && ram_we)
  `LGN_ASSERT_KNOWN(a_req_known, {req_valid_o, beat_valid_o})

endmodule
