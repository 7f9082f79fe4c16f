// Properties of lgn_record_fifo, for the proof and bound into the testbench
`include "lgn_prop.svh"

module lgn_record_fifo_props
  import lgn_pkg::*;
  import lgn_meas_pkg::*;
#(
    parameter int unsigned Records = FifoRecords,
    localparam int unsigned SlotW = $clog2(Records),
    localparam int unsigned RamAddrW = $clog2(Records * LinesPerRecord)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     take_o,
    input logic     drop_o,
    input reg_req_t reg_req_i,
    input reg_rsp_t reg_rsp_o,

    input logic                ram_req_i,
    input logic                ram_we_i,
    input logic [RamAddrW-1:0] ram_addr_i
);

  localparam int unsigned CountW = $clog2(Records + 1);
  localparam int unsigned WordW = $clog2(RecordBytes / 4);
  localparam int unsigned LineWordW = $clog2(LineW / RegDataW);
  localparam int unsigned Lines = Records * LinesPerRecord;

  // Host reads of FIFO_DATA, seen at their answer
  logic data_req_q, word_read, record_read;
  logic [WordW-1:0] words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) data_req_q <= 1'b0;
    else data_req_q <= reg_req_i.valid && !reg_req_i.write && !reg_rsp_o.ready &&
                       reg_req_i.addr[11:0] == RegFifoData;
  end

  assign word_read = reg_rsp_o.ready && !reg_rsp_o.error && data_req_q;
  assign record_read = word_read && words_q == '1;

  // Records taken and not yet read, with their slots in order of arrival
  logic [CountW-1:0] held_q;
  logic [SlotW-1:0] write_slot_q, read_slot_q, newest_slot;
  logic [LineSelW:0] lines_q;
  logic opened_q;
  logic [Lines-1:0] written_q;
  logic ram_write, ram_read;
  logic [SlotW-1:0] ram_slot;
  logic [LineSelW-1:0] ram_line;

  assign newest_slot = write_slot_q - 1'b1;
  assign ram_write = ram_req_i && ram_we_i;
  assign ram_read = ram_req_i && !ram_we_i;
  assign ram_slot = ram_addr_i[RamAddrW-1:LineSelW];
  assign ram_line = ram_addr_i[LineSelW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      write_slot_q <= '0;
      read_slot_q <= '0;
      words_q <= '0;
      lines_q <= '0;
      opened_q <= 1'b0;
      written_q <= '0;
    end else begin
      held_q <= held_q + CountW'(take_o) - CountW'(record_read);
      if (take_o) begin
        write_slot_q <= write_slot_q + 1'b1;
        lines_q <= '0;
        opened_q <= 1'b1;
      end
      if (ram_write) begin
        lines_q <= lines_q + 1'b1;
        written_q[{ram_slot, ram_line}] <= 1'b1;
      end
      if (word_read) words_q <= words_q + 1'b1;
      if (record_read) begin
        read_slot_q <= read_slot_q + 1'b1;
        for (int unsigned line = 0; line < LinesPerRecord; line++) begin
          written_q[{read_slot_q, LineSelW'(line)}] <= 1'b0;
        end
      end
    end
  end

  // A record is taken only into a free slot and dropped only when every slot
  // is held, after the lines of the record before it are all written. The
  // slot is freed when the last word is accepted, a cycle ahead of its answer,
  // so a record read in this cycle no longer holds its slot.
  logic [CountW-1:0] held;
  assign held = held_q - CountW'(record_read);

  `LGN_PROP(p_held_bound, held_q <= CountW'(Records))
  `LGN_PROP(p_take_free, !take_o || held < CountW'(Records))
  `LGN_PROP(p_drop_full, !drop_o || held == CountW'(Records))
  `LGN_PROP(p_take_or_drop, !(take_o && drop_o))
  `LGN_PROP(p_record_whole, !(take_o || drop_o) || !opened_q || lines_q == (LineSelW + 1)'(LinesPerRecord))

  // Each line goes to the next line of the newest slot, which holds no unread line
  `LGN_PROP(p_write_slot, !ram_write || (opened_q && ram_slot == newest_slot))
  `LGN_PROP(p_write_line, !ram_write || ram_line == lines_q[LineSelW-1:0])
  `LGN_PROP(p_write_unread, !ram_write || !written_q[{ram_slot, ram_line}])

  // The host reads the head slot, line by line, and only lines already written
  `LGN_PROP(p_read_slot, !ram_read || ram_slot == read_slot_q)
  `LGN_PROP(p_read_line, !ram_read || ram_line == words_q[WordW-1:LineWordW])
  `LGN_PROP(p_read_written, !ram_read || written_q[{ram_slot, ram_line}])
  `LGN_PROP(p_read_held, !word_read || held_q != '0)

endmodule

`ifndef FORMAL
bind lgn_record_fifo lgn_record_fifo_props #(
    .Records(Records)
) u_record_fifo_props (
    .ram_req_i (u_ram.req_i),
    .ram_we_i  (u_ram.we_i),
    .ram_addr_i(u_ram.addr_i),
    .*
);
`endif
