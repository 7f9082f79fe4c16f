// Per-channel registers and channel commands. A channel's configuration lives in the bank
// that runs it, and we reach it one word at a time over the configuration port. Start
// parameters, correction amounts and handover settings stay here in a RAM, and the few
// fields that the handover and aiding paths read at any time in flops. An access reads the
// RAM word as it is accepted and then registers the channel's record and live status,
// waits for the bank's answer when it reads a configuration word, then checks the access,
// writes the record or the word back and issues any command, so commands leave in the
// order their writes complete. We count generations here and treat a channel as idle only
// when its status shows the idle state with the last generation issued, which keeps
// configuration writes out until the bank has taken a start. Aiding records and the
// handover sequencer send their commands only while no register access is in progress,
// so they never pass a host command and always see its record written back.
`include "lgn_assert.svh"

module lgn_chan_ctrl
  import lgn_pkg::*;
  import lgn_host_pkg::*;
  import lgn_bank_pkg::*;
#(
    parameter int unsigned NumChannels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output cfg_req_t cfg_req_o,
    input  cfg_rsp_t cfg_rsp_i,

    output logic cmd_valid_o,
    output chan_cmd_t cmd_o,
    input chan_status_t [NumChannels-1:0] status_i,
    input logic [MaxBands-1:0][CarrFreqW-1:0] band_if_i,

    input  logic     aid_valid_i,
    input  aid_req_t aid_i,
    output logic     aid_ready_o,
    output logic     aid_accept_o,
    output logic     aid_drop_o,

    output logic                    aid_jerk_valid_o,
    output lgn_track_pkg::aid_jerk_t aid_jerk_o,

    input  logic       capture_valid_i,
    input  capture_t   capture_i,
    output chan_t      sync_chan_o,
    input  sync_view_t sync_view_i,
    output logic       handover_refused_o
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

  // COMMAND bits
  localparam int unsigned CmdBitStart = 0;
  localparam int unsigned CmdBitStop = 1;
  localparam int unsigned CmdBitHandover = 2;
  localparam int unsigned CmdBitSecData = 8;
  localparam int unsigned CmdBitSecPilot = 9;

  localparam int unsigned HighW = CarrFreqW - 32;
  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;

  localparam int unsigned ViewDepth = 2 ** IndexW;

  chan_held_t held_q[NumChannels];
  chan_held_t held_view[ViewDepth];
  logic [NumChannels-1:0] stored_q;
  logic [ViewDepth-1:0] stored_view;
  chan_status_t [ViewDepth-1:0] status_view;
  logic [ViewDepth-1:0] refused_view;

  // Access pipeline
  logic busy_q;
  logic select_q;
  logic wait_q;
  logic execute_q;
  logic follow_q;
  logic write_q;
  logic [RegDataW-1:0] wdata_q;
  chan_t chan_q;
  logic chan_ok_q;
  logic [7:0] offset_q;
  chan_regs_t sel_q;
  chan_state_e live_state_q;
  gen_t live_gen_q;
  logic live_start_late_q;
  logic live_aid_on_q;
  status_snap_t live_q;
  status_snap_t snap_q;
  reg_rsp_t rsp_q;
  cfg_req_t cfg_req_q;
  logic cfg_pending_q;
  logic cfg_waiting;
  logic [RegDataW-1:0] cfg_word_q;
  logic accept;
  logic accept_ok;
  logic [IndexW-1:0] chan_index;

  // Execute stage results
  chan_regs_t rec_new;
  logic write_back;
  logic access_error;
  logic [RegDataW-1:0] read_data;
  logic is_config;
  logic in_bank;
  logic cfg_write;
  logic channel_idle;
  logic cmd_start;
  logic cmd_stop;
  logic cmd_sec;
  logic cmd_handover;
  logic handover_write;
  logic issue_now;
  chan_cmd_t cmd_now;
  logic cmd_valid_q;
  chan_cmd_t cmd_q;
  chan_cmd_t follow_cmd_q;
  logic [NumChannels-1:0] refused_q;

  // Handover
  logic handover_busy;
  chan_t handover_target;
  logic handover_refused;
  chan_t source;
  logic [IndexW-1:0] source_index;
  logic source_running;
  logic handover_req;
  logic handover_gnt;
  chan_cmd_t handover_cmd;

  // Aiding records
  chan_t aid_chan;
  logic [IndexW-1:0] aid_index;
  logic aid_running;
  logic aid_take;
  chan_cmd_t aid_cmd;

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

  // Secondary-index correction command
  function automatic chan_cmd_t sec_command(chan_t chan, gen_t gen, logic [SecIndexW-1:0] data,
                                            logic [SecIndexW-1:0] pilot, logic apply_data,
                                            logic apply_pilot);
    chan_cmd_t cmd = '0;
    cmd.op = CmdSecCorrect;
    cmd.chan = chan;
    cmd.gen = gen;
    cmd.data_corr.valid = apply_data;
    cmd.data_corr.amount = data;
    cmd.pilot_corr.valid = apply_pilot;
    cmd.pilot_corr.amount = pilot;
    return cmd;
  endfunction

  // Views of the channel arrays with a power-of-two number of entries, zero past the
  // last channel, so that no channel index reads past the end of an array
  for (genvar c = 0; c < ViewDepth; c++) begin : g_view
    if (c < NumChannels) begin : g_chan
      assign held_view[c] = held_q[c];
      assign stored_view[c] = stored_q[c];
      assign status_view[c] = status_i[c];
      assign refused_view[c] = refused_q[c];
    end else begin : g_pad
      assign held_view[c] = '0;
      assign stored_view[c] = 1'b0;
      assign status_view[c] = '0;
      assign refused_view[c] = 1'b0;
    end
  end

  // Accept
  assign accept = reg_req_i.valid && !busy_q && !rsp_q.ready && !handover_gnt && !aid_take;
  assign accept_ok = (reg_req_i.addr[RegAddrW-1:16] == RegionChannel[RegAddrW-1:16]) &&
      (reg_req_i.addr[15:8+ChanW] == '0) && (32'(reg_req_i.addr[8+:ChanW]) < NumChannels);
  assign chan_index = chan_q[IndexW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      select_q <= 1'b0;
      wait_q <= 1'b0;
      execute_q <= 1'b0;
      follow_q <= 1'b0;
      write_q <= 1'b0;
      wdata_q <= '0;
      offset_q <= '0;
      chan_q <= '0;
      chan_ok_q <= 1'b0;
    end else begin
      select_q  <= accept;
      wait_q    <= (select_q || wait_q) && cfg_waiting;
      execute_q <= (select_q || wait_q) && !cfg_waiting;
      follow_q  <= execute_q && issue_now && cmd_sec && (cmd_start || cmd_stop);
      if (accept) begin
        busy_q <= 1'b1;
        write_q <= reg_req_i.write;
        wdata_q <= reg_req_i.wdata;
        offset_q <= reg_req_i.addr[7:0];
        chan_q <= accept_ok ? reg_req_i.addr[8+:ChanW] : '0;
        chan_ok_q <= accept_ok;
      end
      if (rsp_q.ready) busy_q <= 1'b0;
    end
  end

  // Configuration port. A configuration word is read while the record is selected, and a
  // checked write goes out from the execute stage.
  assign cfg_waiting = cfg_pending_q && !cfg_rsp_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_req_q <= '0;
      cfg_pending_q <= 1'b0;
      cfg_word_q <= '0;
    end else begin
      cfg_req_q.valid <= 1'b0;
      if (accept && accept_ok && bank_word(reg_req_i.addr[7:0])) begin
        cfg_req_q <= '{
            valid: 1'b1,
            write: 1'b0,
            chan: reg_req_i.addr[8+:ChanW],
            word: config_word(reg_req_i.addr[7:0]),
            wdata: '0
        };
        cfg_pending_q <= 1'b1;
      end else if (cfg_write) begin
        cfg_req_q <= '{
            valid: 1'b1,
            write: 1'b1,
            chan: chan_q,
            word: config_word(offset_q),
            wdata: wdata_q
        };
      end
      if (cfg_pending_q && cfg_rsp_i.valid) begin
        cfg_pending_q <= 1'b0;
        cfg_word_q <= cfg_rsp_i.rdata;
      end
    end
  end

  assign cfg_req_o = cfg_req_q;

  // Stored fields. The word is read as an access is accepted and arrives in the select
  // stage, and the execute stage writes the record back, so the two never meet on the
  // one port. A word not written since reset reads as zero, as the flops did.
  logic ram_req, ram_write;
  logic [IndexW-1:0] ram_addr;
  chan_stored_t ram_wdata, ram_rdata, stored_word;

  assign ram_write = write_back;
  assign ram_req = (accept && accept_ok) || ram_write;
  assign ram_addr = ram_write ? chan_index : reg_req_i.addr[8+:IndexW];
  assign ram_wdata = '{
          start: rec_new.start,
          handover: rec_new.handover,
          sec_data: rec_new.sec_data,
          sec_pilot: rec_new.sec_pilot
      };
  assign stored_word = stored_view[chan_index] ? ram_rdata : '0;

  lgn_ram_sp #(
      .Depth(NumChannels),
      .Width($bits(chan_stored_t))
  ) u_stored (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Select the channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= '0;
      live_state_q <= ChanIdle;
      live_gen_q <= '0;
      live_start_late_q <= 1'b0;
      live_aid_on_q <= 1'b0;
      live_q <= '0;
    end else if (select_q) begin
      sel_q <= '{
          track: held_view[chan_index].track,
          cfg_written: held_view[chan_index].cfg_written,
          code_len_written: held_view[chan_index].code_len_written,
          start: stored_word.start,
          handover: stored_word.handover,
          sec_data: stored_word.sec_data,
          sec_pilot: stored_word.sec_pilot,
          gen: held_view[chan_index].gen
      };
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

  // Check, write and command
  assign is_config = (offset_q < OffStartIndexLo);
  assign in_bank = bank_word(offset_q);
  assign channel_idle = (live_state_q == ChanIdle) && (live_gen_q == sel_q.gen);
  assign cmd_start = wdata_q[CmdBitStart];
  assign cmd_stop = wdata_q[CmdBitStop];
  assign cmd_sec = wdata_q[CmdBitSecData] || wdata_q[CmdBitSecPilot];
  assign cmd_handover = wdata_q[CmdBitHandover];

  always_comb begin
    rec_new = sel_q;
    access_error = 1'b0;
    read_data = '0;

    if (offset_q[1:0] != 2'b00) begin
      access_error = 1'b1;
    end else if (in_bank) begin
      // Fields of a written word that a start needs. Refused values never reach them.
      read_data = cfg_word_q;
      case (offset_q)
        OffCfg: begin
          rec_new.track.band  = band_e'(wdata_q[1:0]);
          rec_new.cfg_written = 1'b1;
        end
        OffCodeLen: rec_new.code_len_written = 1'b1;
        OffCompCfg + OffData: rec_new.track.data_on = (wdata_q[1:0] != 2'd0);
        OffCompCfg + OffPilot: rec_new.track.pilot_on = (wdata_q[1:0] != 2'd0);
        OffCompSec + OffData: rec_new.track.data_sec_len = wdata_q[16+:SecLenW];
        OffCompSec + OffPilot: rec_new.track.pilot_sec_len = wdata_q[16+:SecLenW];
        default: ;
      endcase
    end else if (offset_q >= OffCompStart + OffData && offset_q <= OffCompStart2 + OffData) begin
      read_data = read_comp_start(sel_q.start.data, offset_q - OffData);
      rec_new.start.data = write_comp_start(sel_q.start.data, offset_q - OffData, wdata_q);
    end else if (offset_q >= OffCompStart + OffPilot && offset_q <= OffCompStart2 + OffPilot) begin
      read_data = read_comp_start(sel_q.start.pilot, offset_q - OffPilot);
      rec_new.start.pilot = write_comp_start(sel_q.start.pilot, offset_q - OffPilot, wdata_q);
    end else begin
      case (offset_q)
        OffStartIndexLo: begin
          read_data = sel_q.start.start_index[31:0];
          rec_new.start.start_index[31:0] = wdata_q;
        end
        OffStartIndexHi: begin
          read_data = sel_q.start.start_index[63:32];
          rec_new.start.start_index[63:32] = wdata_q;
        end
        OffCarrFreqLo: begin
          read_data = sel_q.start.carr_freq[31:0];
          rec_new.start.carr_freq[31:0] = wdata_q;
        end
        OffCarrFreqHi: begin
          read_data[HighW-1:0] = sel_q.start.carr_freq[CarrFreqW-1:32];
          rec_new.start.carr_freq[CarrFreqW-1:32] = wdata_q[HighW-1:0];
        end
        OffCarrRate: begin
          read_data = $unsigned(sel_q.start.carr_rate);
          rec_new.start.carr_rate = $signed(wdata_q);
        end
        OffCodeFreqLo: begin
          read_data = sel_q.start.code_freq[31:0];
          rec_new.start.code_freq[31:0] = wdata_q;
        end
        OffCodeFreqHi: begin
          read_data[HighW-1:0] = sel_q.start.code_freq[CodeFreqW-1:32];
          rec_new.start.code_freq[CodeFreqW-1:32] = wdata_q[HighW-1:0];
        end
        OffCodeChip: begin
          read_data[ChipW-1:0] = sel_q.start.chip;
          rec_new.start.chip   = wdata_q[ChipW-1:0];
        end
        OffCodeFracLo: begin
          read_data = sel_q.start.code_frac[31:0];
          rec_new.start.code_frac[31:0] = wdata_q;
        end
        OffCodeFracHi: begin
          read_data[HighW-1:0] = sel_q.start.code_frac[CodeFracW-1:32];
          rec_new.start.code_frac[CodeFracW-1:32] = wdata_q[HighW-1:0];
        end
        OffCommand: begin
          if (cmd_start || cmd_stop) rec_new.gen = sel_q.gen + 1'b1;
        end
        OffSecCorrect: begin
          read_data[SecIndexW-1:0] = sel_q.sec_data;
          read_data[16+:SecIndexW] = sel_q.sec_pilot;
          rec_new.sec_data = wdata_q[SecIndexW-1:0];
          rec_new.sec_pilot = wdata_q[16+:SecIndexW];
        end
        OffHandover: begin
          read_data[ChanW-1:0] = sel_q.handover.source;
          read_data[11:8] = sel_q.handover.epoch_len;
          read_data[23:16] = sel_q.handover.skip;
          rec_new.handover.source = wdata_q[ChanW-1:0];
          rec_new.handover.epoch_len = wdata_q[11:8];
          rec_new.handover.skip = wdata_q[23:16];
        end
        OffHandoverOffset: begin
          read_data = sel_q.handover.offset;
          rec_new.handover.offset = wdata_q;
        end
        OffStatus: begin
          read_data[1:0] = live_state_q;
          read_data[4+:GenW] = live_gen_q;
          read_data[8] = live_start_late_q;
          read_data[9] = refused_view[chan_index];
          read_data[10] = live_aid_on_q;
          read_data[11] = handover_busy && (handover_target == chan_q);
          access_error = write_q;
        end
        OffCodePos: begin
          read_data[EpochW-1:0] = snap_q.epoch;
          read_data[16+:ChipW] = snap_q.chip;
          access_error = write_q;
        end
        OffCodePhase: begin
          read_data = snap_q.code_frac[CodeFracW-1:16];
          access_error = write_q;
        end
        OffCarrCycles: begin
          read_data = snap_q.carr_cycles;
          access_error = write_q;
        end
        OffCarrPhase: begin
          read_data = snap_q.carr_phase[CarrPhaseW-1:16];
          access_error = write_q;
        end
        OffCarrFreqNowLo: begin
          read_data = snap_q.carr_freq[31:0];
          access_error = write_q;
        end
        OffCarrFreqNowHi: begin
          read_data[HighW-1:0] = snap_q.carr_freq[CarrFreqW-1:32];
          access_error = write_q;
        end
        OffSecPos: begin
          read_data[SecIndexW-1:0] = snap_q.data_sec_index;
          read_data[16+:SecIndexW] = snap_q.pilot_sec_index;
          access_error = write_q;
        end
        default: access_error = 1'b1;
      endcase
    end

    // Reserved band and code source encodings, and values outside the
    // spacing and code length ranges
    if (write_q && offset_q == OffCfg && wdata_q[1]) access_error = 1'b1;
    if (write_q && offset_q == OffCfg && !spacing_valid(
            wdata_q[8+:SpacingW], wdata_q[16+:SpacingW]
        )) begin
      access_error = 1'b1;
    end
    if (write_q && offset_q == OffCodeLen && wdata_q[ChipW-1:0] < ChipW'(MinCodeLen)) begin
      access_error = 1'b1;
    end
    if (write_q && (offset_q == OffCompCfg + OffData || offset_q == OffCompCfg + OffPilot) &&
        wdata_q[1:0] == 2'd3) begin
      access_error = 1'b1;
    end

    // A start needs CFG and CODE_LEN written with values in their ranges
    if (write_q && offset_q == OffCommand && (cmd_start || cmd_handover) &&
        !(sel_q.cfg_written && sel_q.code_len_written)) begin
      access_error = 1'b1;
    end

    // A handover is written alone, and one at a time
    if (write_q && offset_q == OffCommand && cmd_handover &&
        (cmd_start || cmd_stop || cmd_sec || handover_busy)) begin
      access_error = 1'b1;
    end

    if (!chan_ok_q) access_error = 1'b1;
    if (write_q && is_config && !channel_idle) access_error = 1'b1;
    if (offset_q == OffCommand) read_data = '0;
    if (access_error) read_data = '0;
  end

  assign write_back = execute_q && write_q && !access_error;
  assign cfg_write  = write_back && in_bank;
  assign issue_now  = write_back && (offset_q == OffCommand) && (cmd_start || cmd_stop || cmd_sec);
  assign handover_write = write_back && (offset_q == OffCommand) && cmd_handover;

  // Start or stop first, then a correction written with it
  always_comb begin
    cmd_now = '0;
    if (cmd_start || cmd_stop) begin
      cmd_now.op = cmd_start ? CmdStart : CmdStop;
      cmd_now.chan = chan_q;
      cmd_now.gen = rec_new.gen;
      cmd_now.start_index = sel_q.start.start_index;
      cmd_now.carr_freq = sel_q.start.carr_freq;
      cmd_now.carr_rate = sel_q.start.carr_rate;
      cmd_now.code_freq = sel_q.start.code_freq;
      cmd_now.chip = sel_q.start.chip;
      cmd_now.code_frac = sel_q.start.code_frac;
      cmd_now.data = sel_q.start.data;
      cmd_now.pilot = sel_q.start.pilot;
      cmd_now.track = sel_q.track;
    end else begin
      cmd_now = sec_command(
        chan_q,
        sel_q.gen,
        sel_q.sec_data,
        sel_q.sec_pilot,
        wdata_q[CmdBitSecData],
        wdata_q[CmdBitSecPilot]
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q <= '0;
      follow_cmd_q <= '0;
    end else begin
      cmd_valid_q <= issue_now || follow_q || handover_gnt || (aid_take && aid_running);
      if (issue_now) cmd_q <= cmd_now;
      else if (follow_q) cmd_q <= follow_cmd_q;
      else if (handover_gnt) cmd_q <= handover_cmd;
      else if (aid_take && aid_running) cmd_q <= aid_cmd;
      if (execute_q) begin
        follow_cmd_q <= sec_command(
            chan_q,
            rec_new.gen,
            sel_q.sec_data,
            sel_q.sec_pilot,
            wdata_q[CmdBitSecData],
            wdata_q[CmdBitSecPilot]
        );
      end
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;

  // Register record write-back, and the generation of a handover's start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) held_q[c] <= '0;
      stored_q <= '0;
    end else if (write_back) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (chan_q == ChanW'(c)) begin
          held_q[c] <= '{
              track: rec_new.track,
              cfg_written: rec_new.cfg_written,
              code_len_written: rec_new.code_len_written,
              gen: rec_new.gen
          };
          stored_q[c] <= 1'b1;
        end
      end
    end else if (handover_gnt && handover_cmd.op == CmdStart) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (handover_cmd.chan == ChanW'(c)) held_q[c].gen <= handover_cmd.gen;
      end
    end
  end

  // Handover refusals shown in STATUS until the next start, stop or handover
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (((issue_now && (cmd_start || cmd_stop)) || handover_write) && chan_q == ChanW'(c)) begin
          refused_q[c] <= 1'b0;
        end
        if (handover_refused && handover_target == ChanW'(c)) refused_q[c] <= 1'b1;
      end
    end
  end

  // Handover sequencer
  assign source_index = source[IndexW-1:0];
  assign source_running = (32'(source) < NumChannels) &&
      (status_view[source_index].state == ChanRunning) &&
      (status_view[source_index].gen == held_view[source_index].gen);
  assign handover_gnt = handover_req && !busy_q;

  lgn_handover #(
      .NumChannels(NumChannels)
  ) u_handover (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (handover_write),
      .target_i        (chan_q),
      .target_regs_i   (sel_q),
      .busy_o          (handover_busy),
      .target_o        (handover_target),
      .refused_o       (handover_refused),
      .source_o        (source),
      .source_running_i(source_running),
      .source_band_i   (held_view[source_index].track.band),
      .source_gen_i    (held_view[source_index].gen),
      .host_cmd_i      (issue_now && (cmd_start || cmd_stop)),
      .host_chan_i     (chan_q),
      .band_if_i       (band_if_i),
      .capture_valid_i (capture_valid_i),
      .capture_i       (capture_i),
      .sync_chan_o     (sync_chan_o),
      .sync_view_i     (sync_view_i),
      .cmd_req_o       (handover_req),
      .cmd_o           (handover_cmd),
      .cmd_gnt_i       (handover_gnt)
  );

  assign handover_refused_o = handover_refused;

  // Aiding records, decided against the channel's state in a free cycle
  assign aid_index = aid_chan[IndexW-1:0];
  assign aid_running = (32'(aid_chan) < NumChannels) &&
      (status_view[aid_index].state == ChanRunning) &&
      (status_view[aid_index].gen == held_view[aid_index].gen);

  lgn_aid_cmd u_aid_cmd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .aid_valid_i     (aid_valid_i),
      .aid_i           (aid_i),
      .aid_ready_o     (aid_ready_o),
      .free_i          (!busy_q && !handover_req),
      .chan_o          (aid_chan),
      .running_i       (aid_running),
      .band_i          (held_view[aid_index].track.band),
      .gen_i           (held_view[aid_index].gen),
      .take_o          (aid_take),
      .cmd_o           (aid_cmd),
      .accept_o        (aid_accept_o),
      .drop_o          (aid_drop_o),
      .jerk_valid_o    (aid_jerk_valid_o),
      .jerk_o          (aid_jerk_o)
  );

  // Status snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
    end else if (execute_q && !write_q && !access_error && (offset_q == OffStatus)) begin
      snap_q <= live_q;
    end
  end

  // Answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= 1'b0;
      if (execute_q && !(issue_now && cmd_sec && (cmd_start || cmd_stop))) begin
        rsp_q.ready <= 1'b1;
        rsp_q.error <= access_error;
        rsp_q.rdata <= read_data;
      end else if (follow_q) begin
        rsp_q.ready <= 1'b1;
        rsp_q.error <= 1'b0;
        rsp_q.rdata <= '0;
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  `LGN_ASSERT_KNOWN(a_req_valid_known, reg_req_i.valid)
  `LGN_ASSERT_STABLE(a_req_stable, reg_req_i.valid, reg_rsp_o.ready, reg_req_i)
  `LGN_ASSERT(a_rsp_requested, reg_rsp_o.ready |-> reg_req_i.valid && busy_q)
  `LGN_ASSERT(a_one_stage, $onehot0({select_q, wait_q, execute_q, follow_q}))
  `LGN_ASSERT(a_stage_busy, (select_q || wait_q || execute_q || follow_q) |-> busy_q)
  `LGN_ASSERT(a_cfg_answer_expected, cfg_rsp_i.valid |-> cfg_pending_q)
  `LGN_ASSERT(a_cfg_write_idle, cfg_req_o.valid && cfg_req_o.write |-> !cfg_pending_q)
  `LGN_ASSERT(a_cmd_pulse, cmd_valid_o |=> !cmd_valid_o || $past(follow_q || handover_gnt || aid_take))
  `LGN_ASSERT(a_cmd_chan, cmd_valid_o |-> (32'(cmd_o.chan) < NumChannels))
  `LGN_ASSERT_NEVER(a_cmd_collision, (issue_now || follow_q) && (handover_gnt || aid_take))
  `LGN_ASSERT_NEVER(a_handover_aid, handover_gnt && aid_take)
  `LGN_ASSERT_NEVER(a_ram_one_access, accept && write_back)
  `LGN_ASSERT(a_jerk_with_aid, aid_jerk_valid_o |-> cmd_valid_o && cmd_o.op == CmdAid)

endmodule
