// Channel records of channel control. The fields that the handover and aiding paths look
// up at any time stay in flops, the start parameters, correction amounts and handover
// settings in a RAM. A register access reads the RAM word as it is accepted and gets the
// whole record in the cycle after its select stage, and its execute stage writes the
// record back, so the read and the write never meet on the one port.
`include "lgn_assert.svh"

module lgn_chan_store
  import lgn_pkg::*;
  import lgn_host_pkg::*;
#(
    parameter  int unsigned NumChannels = 64,
    localparam int unsigned IndexW      = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Record of the access in flight
    input  logic                    read_i,
    input  logic       [IndexW-1:0] read_index_i,
    input  logic                    select_i,
    input  chan_t                   chan_i,
    output chan_regs_t              record_o,
    input  logic                    write_i,
    input  chan_regs_t              record_i,

    // Generation of a handover start
    input logic  gen_write_i,
    input chan_t gen_chan_i,
    input gen_t  gen_i,

    // Lookups of the handover source and of the waiting aiding record
    input  chan_status_t [NumChannels-1:0] status_i,
    input  chan_t                          source_i,
    output logic                           source_running_o,
    output band_e                          source_band_o,
    output gen_t                           source_gen_o,
    input  chan_t                          aid_chan_i,
    output logic                           aid_running_o,
    output band_e                          aid_band_o,
    output gen_t                           aid_gen_o
);

  localparam int unsigned ViewDepth = 2 ** IndexW;

  chan_held_t held_q[NumChannels];
  logic [NumChannels-1:0] stored_q;
  chan_regs_t record_q;

  chan_held_t held_view[ViewDepth];
  logic [ViewDepth-1:0] stored_view;
  chan_status_t [ViewDepth-1:0] status_view;

  logic [IndexW-1:0] chan_index;
  logic [IndexW-1:0] source_index;
  logic [IndexW-1:0] aid_index;

  logic ram_req;
  logic [IndexW-1:0] ram_addr;
  chan_stored_t ram_wdata;
  chan_stored_t ram_rdata;
  chan_stored_t stored_word;

  // Views of the channel arrays with a power-of-two number of entries, zero past the
  // last channel, so that no channel index reads past the end of an array
  for (genvar c = 0; c < ViewDepth; c++) begin : g_view
    if (c < NumChannels) begin : g_chan
      assign held_view[c]   = held_q[c];
      assign stored_view[c] = stored_q[c];
      assign status_view[c] = status_i[c];
    end else begin : g_pad
      assign held_view[c]   = '0;
      assign stored_view[c] = 1'b0;
      assign status_view[c] = '0;
    end
  end

  assign chan_index = chan_i[IndexW-1:0];
  assign source_index = source_i[IndexW-1:0];
  assign aid_index = aid_chan_i[IndexW-1:0];

  // Stored fields. A word not written since reset reads as zero, as the flops did.
  assign ram_req = read_i || write_i;
  assign ram_addr = write_i ? chan_index : read_index_i;
  assign ram_wdata = '{
          start: record_i.start,
          handover: record_i.handover,
          sec_data: record_i.sec_data,
          sec_pilot: record_i.sec_pilot
      };
  assign stored_word = stored_view[chan_index] ? ram_rdata : '0;

  lgn_ram_sp #(
      .Depth(NumChannels),
      .Width($bits(chan_stored_t))
  ) u_stored (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (write_i),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
    end else if (select_i) begin
      record_q <= '{
          track: held_view[chan_index].track,
          cfg_written: held_view[chan_index].cfg_written,
          code_len_written: held_view[chan_index].code_len_written,
          start: stored_word.start,
          handover: stored_word.handover,
          sec_data: stored_word.sec_data,
          sec_pilot: stored_word.sec_pilot,
          gen: held_view[chan_index].gen
      };
    end
  end

  assign record_o = record_q;

  // Write-back, and the generation of a handover's start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) held_q[c] <= '0;
      stored_q <= '0;
    end else if (write_i) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (chan_i == ChanW'(c)) begin
          held_q[c] <= '{
              track: record_i.track,
              cfg_written: record_i.cfg_written,
              code_len_written: record_i.code_len_written,
              gen: record_i.gen
          };
          stored_q[c] <= 1'b1;
        end
      end
    end else if (gen_write_i) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (gen_chan_i == ChanW'(c)) held_q[c].gen <= gen_i;
      end
    end
  end

  // Lookups. A channel runs for a handover or a record only with the generation of the
  // last command that channel control issued to it.
  assign source_running_o = (32'(source_i) < NumChannels) &&
      (status_view[source_index].state == ChanRunning) &&
      (status_view[source_index].gen == held_view[source_index].gen);
  assign source_band_o = held_view[source_index].track.band;
  assign source_gen_o = held_view[source_index].gen;

  assign aid_running_o = (32'(aid_chan_i) < NumChannels) &&
      (status_view[aid_index].state == ChanRunning) &&
      (status_view[aid_index].gen == held_view[aid_index].gen);
  assign aid_band_o = held_view[aid_index].track.band;
  assign aid_gen_o = held_view[aid_index].gen;

  `LGN_ASSERT_NEVER(a_ram_one_access, read_i && write_i)
  `LGN_ASSERT(a_write_chan, write_i |-> 32'(chan_i) < NumChannels)

endmodule
