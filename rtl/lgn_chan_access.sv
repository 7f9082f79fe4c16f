// Register access decoder of channel control. An access to a channel block reads the
// configuration word from the channel's bank when the bank holds it, registers the
// channel's live status in its select stage, and in its execute stage checks the access,
// builds the record to write back and the read data. A checked write of a bank word goes
// back to the bank, and a STATUS read keeps the snapshot for the reads of 0xA4 to 0xBC.
`include "lgn_assert.svh"

module lgn_chan_access
  import lgn_pkg::*;
  import lgn_host_pkg::*;
  import lgn_bank_pkg::*;
#(
    parameter int unsigned NumChannels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Access as it is accepted
    input logic        accept_i,
    input logic  [7:0] accept_offset_i,
    input chan_t       accept_chan_i,

    // Access in flight
    input logic                 select_i,
    input logic                 execute_i,
    input logic                 write_i,
    input logic  [         7:0] offset_i,
    input logic  [RegDataW-1:0] wdata_i,
    input chan_t                chan_i,
    input logic                 chan_ok_i,

    output cfg_req_t cfg_req_o,
    input  cfg_rsp_t cfg_rsp_i,
    output logic     cfg_waiting_o,

    input chan_regs_t                     record_i,
    input chan_status_t [NumChannels-1:0] status_i,
    input logic                           refused_i,
    input logic                           handover_busy_i,
    input chan_t                          handover_target_i,

    output chan_regs_t                record_o,
    output logic                      write_back_o,
    output logic                      command_o,
    output logic                      error_o,
    output logic       [RegDataW-1:0] read_data_o
);

  // Register offsets inside a channel block
  localparam logic [7:0] OffCfg = 8'h00;
  localparam logic [7:0] OffCodeLen = 8'h04;
  localparam logic [7:0] OffCodeRatio = 8'h08;
  localparam logic [7:0] OffData = 8'h20;
  localparam logic [7:0] OffPilot = 8'h40;
  localparam logic [7:0] OffCompCfg = 8'h00;
  localparam logic [7:0] OffCompSec = 8'h14;
  localparam logic [7:0] OffCompStart = 8'h18;
  localparam logic [7:0] OffCompStart2 = 8'h1C;
  localparam logic [7:0] OffStartIndexLo = 8'h60;
  localparam logic [7:0] OffStartIndexHi = 8'h64;
  localparam logic [7:0] OffCarrFreqLo = 8'h68;
  localparam logic [7:0] OffCarrFreqHi = 8'h6C;
  localparam logic [7:0] OffCarrRate = 8'h70;
  localparam logic [7:0] OffCodeFreqLo = 8'h74;
  localparam logic [7:0] OffCodeFreqHi = 8'h78;
  localparam logic [7:0] OffCodeChip = 8'h7C;
  localparam logic [7:0] OffCodeFracLo = 8'h80;
  localparam logic [7:0] OffCodeFracHi = 8'h84;
  localparam logic [7:0] OffCommand = 8'h88;
  localparam logic [7:0] OffSecCorrect = 8'h8C;
  localparam logic [7:0] OffHandover = 8'h90;
  localparam logic [7:0] OffHandoverOffset = 8'h94;
  localparam logic [7:0] OffStatus = 8'hA0;
  localparam logic [7:0] OffCodePos = 8'hA4;
  localparam logic [7:0] OffCodePhase = 8'hA8;
  localparam logic [7:0] OffCarrCycles = 8'hAC;
  localparam logic [7:0] OffCarrPhase = 8'hB0;
  localparam logic [7:0] OffCarrFreqNowLo = 8'hB4;
  localparam logic [7:0] OffCarrFreqNowHi = 8'hB8;
  localparam logic [7:0] OffSecPos = 8'hBC;

  localparam int unsigned HighW = CarrFreqW - 32;
  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned ViewDepth = 2 ** IndexW;

  chan_status_t [ViewDepth-1:0] status_view;
  logic [IndexW-1:0] chan_index;

  cfg_req_t cfg_req_q;
  logic cfg_pending_q;
  logic [RegDataW-1:0] cfg_word_q;
  logic cfg_write;

  chan_state_e live_state_q;
  gen_t live_gen_q;
  logic live_start_late_q;
  logic live_aid_on_q;
  status_snap_t live_q;
  status_snap_t snap_q;

  chan_regs_t rec_new;
  logic access_error;
  logic [RegDataW-1:0] read_data;
  logic is_config;
  logic in_bank;
  logic channel_idle;
  logic cmd_start;
  logic cmd_stop;
  logic cmd_sec;
  logic cmd_handover;
  logic write_back;

  // Configuration words held by the bank: CFG, CODE_LEN, CODE_RATIO and the first six
  // words of each component block
  function automatic logic bank_word(logic [7:0] offset);
    return offset <= OffCodeRatio || (offset >= OffData && offset < OffCompStart + OffData) ||
        (offset >= OffPilot && offset < OffCompStart + OffPilot);
  endfunction

  function automatic cfg_word_e config_word(logic [7:0] offset);
    if (offset >= OffPilot) return cfg_word_e'(4'(CfgWordPilotCfg) + 4'((offset - OffPilot) >> 2));
    if (offset >= OffData) return cfg_word_e'(4'(CfgWordDataCfg) + 4'((offset - OffData) >> 2));
    return cfg_word_e'(offset[5:2]);
  endfunction

  function automatic comp_start_t write_comp_start(comp_start_t comp, logic [7:0] word,
                                                   logic [RegDataW-1:0] wdata);
    comp_start_t next = comp;
    case (word)
      OffCompStart: begin
        next.state_a = wdata[15:0];
        next.state_b = wdata[31:16];
      end
      OffCompStart2: begin
        next.count_a   = wdata[ChipW-1:0];
        next.sec_index = wdata[16+:SecIndexW];
      end
      default: ;
    endcase
    return next;
  endfunction

  function automatic logic [RegDataW-1:0] read_comp_start(comp_start_t start, logic [7:0] word);
    logic [RegDataW-1:0] data = '0;
    case (word)
      OffCompStart: data = {start.state_b, start.state_a};
      OffCompStart2: begin
        data[ChipW-1:0]     = start.count_a;
        data[16+:SecIndexW] = start.sec_index;
      end
      default:      ;
    endcase
    return data;
  endfunction

  for (genvar c = 0; c < ViewDepth; c++) begin : g_view
    if (c < NumChannels) begin : g_chan
      assign status_view[c] = status_i[c];
    end else begin : g_pad
      assign status_view[c] = '0;
    end
  end

  assign chan_index = chan_i[IndexW-1:0];

  // Configuration port. A configuration word is read while the record is selected, and a
  // checked write goes out from the execute stage.
  assign cfg_waiting_o = cfg_pending_q && !cfg_rsp_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_req_q <= '0;
      cfg_pending_q <= 1'b0;
      cfg_word_q <= '0;
    end else begin
      cfg_req_q.valid <= 1'b0;
      if (accept_i && bank_word(accept_offset_i)) begin
        cfg_req_q <= '{
            valid: 1'b1,
            write: 1'b0,
            chan: accept_chan_i,
            word: config_word(accept_offset_i),
            wdata: '0
        };
        cfg_pending_q <= 1'b1;
      end else if (cfg_write) begin
        cfg_req_q <= '{
            valid: 1'b1,
            write: 1'b1,
            chan: chan_i,
            word: config_word(offset_i),
            wdata: wdata_i
        };
      end
      if (cfg_pending_q && cfg_rsp_i.valid) begin
        cfg_pending_q <= 1'b0;
        cfg_word_q <= cfg_rsp_i.rdata;
      end
    end
  end

  assign cfg_req_o = cfg_req_q;

  // Live status of the channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_state_q <= ChanIdle;
      live_gen_q <= '0;
      live_start_late_q <= 1'b0;
      live_aid_on_q <= 1'b0;
      live_q <= '0;
    end else if (select_i) begin
      live_state_q <= status_view[chan_index].state;
      live_gen_q <= status_view[chan_index].gen;
      live_start_late_q <= status_view[chan_index].start_late;
      live_aid_on_q <= status_view[chan_index].aid_on;
      live_q.epoch <= status_view[chan_index].epoch;
      live_q.chip <= status_view[chan_index].chip;
      live_q.code_frac <= status_view[chan_index].code_frac;
      live_q.carr_cycles <= status_view[chan_index].carr_cycles;
      live_q.carr_phase <= status_view[chan_index].carr_phase;
      live_q.carr_freq <= status_view[chan_index].carr_freq;
      live_q.data_sec_index <= status_view[chan_index].data_sec_index;
      live_q.pilot_sec_index <= status_view[chan_index].pilot_sec_index;
    end
  end

  // Check and write
  assign is_config = (offset_i < OffStartIndexLo);
  assign in_bank = bank_word(offset_i);
  assign channel_idle = (live_state_q == ChanIdle) && (live_gen_q == record_i.gen);
  assign cmd_start = wdata_i[CmdBitStart];
  assign cmd_stop = wdata_i[CmdBitStop];
  assign cmd_sec = wdata_i[CmdBitSecData] || wdata_i[CmdBitSecPilot];
  assign cmd_handover = wdata_i[CmdBitHandover];

  always_comb begin
    rec_new = record_i;
    access_error = 1'b0;
    read_data = '0;

    if (offset_i[1:0] != 2'b00) begin
      access_error = 1'b1;
    end else if (in_bank) begin
      // Fields of a written word that a start needs. Refused values never reach them.
      read_data = cfg_word_q;
      case (offset_i)
        OffCfg: begin
          rec_new.track.band  = band_e'(wdata_i[1:0]);
          rec_new.cfg_written = 1'b1;
        end
        OffCodeLen: rec_new.code_len_written = 1'b1;
        OffCompCfg + OffData: rec_new.track.data_on = (wdata_i[1:0] != 2'd0);
        OffCompCfg + OffPilot: rec_new.track.pilot_on = (wdata_i[1:0] != 2'd0);
        OffCompSec + OffData: rec_new.track.data_sec_len = wdata_i[16+:SecLenW];
        OffCompSec + OffPilot: rec_new.track.pilot_sec_len = wdata_i[16+:SecLenW];
        default: ;
      endcase
    end else if (offset_i >= OffCompStart + OffData && offset_i <= OffCompStart2 + OffData) begin
      read_data = read_comp_start(record_i.start.data, offset_i - OffData);
      rec_new.start.data = write_comp_start(record_i.start.data, offset_i - OffData, wdata_i);
    end else if (offset_i >= OffCompStart + OffPilot && offset_i <= OffCompStart2 + OffPilot) begin
      read_data = read_comp_start(record_i.start.pilot, offset_i - OffPilot);
      rec_new.start.pilot = write_comp_start(record_i.start.pilot, offset_i - OffPilot, wdata_i);
    end else begin
      case (offset_i)
        OffStartIndexLo: begin
          read_data = record_i.start.start_index[31:0];
          rec_new.start.start_index[31:0] = wdata_i;
        end
        OffStartIndexHi: begin
          read_data = record_i.start.start_index[63:32];
          rec_new.start.start_index[63:32] = wdata_i;
        end
        OffCarrFreqLo: begin
          read_data = record_i.start.carr_freq[31:0];
          rec_new.start.carr_freq[31:0] = wdata_i;
        end
        OffCarrFreqHi: begin
          read_data[HighW-1:0] = record_i.start.carr_freq[CarrFreqW-1:32];
          rec_new.start.carr_freq[CarrFreqW-1:32] = wdata_i[HighW-1:0];
        end
        OffCarrRate: begin
          read_data = $unsigned(record_i.start.carr_rate);
          rec_new.start.carr_rate = $signed(wdata_i);
        end
        OffCodeFreqLo: begin
          read_data = record_i.start.code_freq[31:0];
          rec_new.start.code_freq[31:0] = wdata_i;
        end
        OffCodeFreqHi: begin
          read_data[HighW-1:0] = record_i.start.code_freq[CodeFreqW-1:32];
          rec_new.start.code_freq[CodeFreqW-1:32] = wdata_i[HighW-1:0];
        end
        OffCodeChip: begin
          read_data[ChipW-1:0] = record_i.start.chip;
          rec_new.start.chip   = wdata_i[ChipW-1:0];
        end
        OffCodeFracLo: begin
          read_data = record_i.start.code_frac[31:0];
          rec_new.start.code_frac[31:0] = wdata_i;
        end
        OffCodeFracHi: begin
          read_data[HighW-1:0] = record_i.start.code_frac[CodeFracW-1:32];
          rec_new.start.code_frac[CodeFracW-1:32] = wdata_i[HighW-1:0];
        end
        OffCommand: begin
          if (cmd_start || cmd_stop) rec_new.gen = record_i.gen + 1'b1;
        end
        OffSecCorrect: begin
          read_data[SecIndexW-1:0] = record_i.sec_data;
          read_data[16+:SecIndexW] = record_i.sec_pilot;
          rec_new.sec_data = wdata_i[SecIndexW-1:0];
          rec_new.sec_pilot = wdata_i[16+:SecIndexW];
        end
        OffHandover: begin
          read_data[ChanW-1:0] = record_i.handover.source;
          read_data[11:8] = record_i.handover.epoch_len;
          read_data[23:16] = record_i.handover.skip;
          rec_new.handover.source = wdata_i[ChanW-1:0];
          rec_new.handover.epoch_len = wdata_i[11:8];
          rec_new.handover.skip = wdata_i[23:16];
        end
        OffHandoverOffset: begin
          read_data = record_i.handover.offset;
          rec_new.handover.offset = wdata_i;
        end
        OffStatus: begin
          read_data[1:0] = live_state_q;
          read_data[4+:GenW] = live_gen_q;
          read_data[8] = live_start_late_q;
          read_data[9] = refused_i;
          read_data[10] = live_aid_on_q;
          read_data[11] = handover_busy_i && (handover_target_i == chan_i);
          access_error = write_i;
        end
        OffCodePos: begin
          read_data[EpochW-1:0] = snap_q.epoch;
          read_data[16+:ChipW] = snap_q.chip;
          access_error = write_i;
        end
        OffCodePhase: begin
          read_data = snap_q.code_frac[CodeFracW-1:16];
          access_error = write_i;
        end
        OffCarrCycles: begin
          read_data = snap_q.carr_cycles;
          access_error = write_i;
        end
        OffCarrPhase: begin
          read_data = snap_q.carr_phase[CarrPhaseW-1:16];
          access_error = write_i;
        end
        OffCarrFreqNowLo: begin
          read_data = snap_q.carr_freq[31:0];
          access_error = write_i;
        end
        OffCarrFreqNowHi: begin
          read_data[HighW-1:0] = snap_q.carr_freq[CarrFreqW-1:32];
          access_error = write_i;
        end
        OffSecPos: begin
          read_data[SecIndexW-1:0] = snap_q.data_sec_index;
          read_data[16+:SecIndexW] = snap_q.pilot_sec_index;
          access_error = write_i;
        end
        default: access_error = 1'b1;
      endcase
    end

    // Reserved band and code source encodings, and values outside the
    // spacing and code length ranges
    if (write_i && offset_i == OffCfg && wdata_i[1]) access_error = 1'b1;
    if (write_i && offset_i == OffCfg && !spacing_valid(
            wdata_i[8+:SpacingW], wdata_i[16+:SpacingW]
        )) begin
      access_error = 1'b1;
    end
    if (write_i && offset_i == OffCodeLen && wdata_i[ChipW-1:0] < ChipW'(MinCodeLen)) begin
      access_error = 1'b1;
    end
    if (write_i && (offset_i == OffCompCfg + OffData || offset_i == OffCompCfg + OffPilot) &&
        wdata_i[1:0] == 2'd3) begin
      access_error = 1'b1;
    end

    // A start needs CFG and CODE_LEN written with values in their ranges
    if (write_i && offset_i == OffCommand && (cmd_start || cmd_handover) &&
        !(record_i.cfg_written && record_i.code_len_written)) begin
      access_error = 1'b1;
    end

    // A handover is written alone, and one at a time
    if (write_i && offset_i == OffCommand && cmd_handover &&
        (cmd_start || cmd_stop || cmd_sec || handover_busy_i)) begin
      access_error = 1'b1;
    end

    if (!chan_ok_i) access_error = 1'b1;
    if (write_i && is_config && !channel_idle) access_error = 1'b1;
    if (offset_i == OffCommand) read_data = '0;
    if (access_error) read_data = '0;
  end

  assign write_back = execute_i && write_i && !access_error;
  assign cfg_write = write_back && in_bank;

  assign record_o = rec_new;
  assign write_back_o = write_back;
  assign command_o = write_back && (offset_i == OffCommand);
  assign error_o = access_error;
  assign read_data_o = read_data;

  // Status snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
    end else if (execute_i && !write_i && !access_error && (offset_i == OffStatus)) begin
      snap_q <= live_q;
    end
  end

  `LGN_ASSERT(a_cfg_answer_expected, cfg_rsp_i.valid |-> cfg_pending_q)
  `LGN_ASSERT(a_cfg_write_idle, cfg_req_o.valid && cfg_req_o.write |-> !cfg_pending_q)
  `LGN_ASSERT_NEVER(a_cfg_write_config, cfg_write && !is_config)

endmodule
