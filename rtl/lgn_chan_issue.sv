// Command issue of channel control. A checked COMMAND write becomes a start or stop with
// the channel's start parameters, or a secondary correction. When both are written, the
// start or stop goes first and the correction in the next cycle. Handover and aiding commands
// take the command register only in cycles that no register access uses, and we keep
// each channel's handover refusal here until its next start, stop or handover write.
`include "lgn_assert.svh"

module lgn_chan_issue
  import lgn_pkg::*;
  import lgn_host_pkg::*;
#(
    parameter int unsigned NumChannels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Accepted COMMAND write and the channel's record
    input logic                         execute_i,
    input logic                         command_i,
    input logic         [ RegDataW-1:0] bits_i,
    input chan_t                        chan_i,
    input chan_start_t                  start_i,
    input track_start_t                 track_i,
    input gen_t                         gen_i,
    input gen_t                         new_gen_i,
    input logic         [SecIndexW-1:0] sec_data_i,
    input logic         [SecIndexW-1:0] sec_pilot_i,

    output logic split_o,
    output logic follow_o,
    output logic host_cmd_o,
    output logic handover_write_o,
    output logic refused_o,

    input logic      handover_gnt_i,
    input chan_cmd_t handover_cmd_i,
    input logic      handover_refused_i,
    input chan_t     handover_target_i,

    input logic      aid_take_i,
    input logic      aid_running_i,
    input chan_cmd_t aid_cmd_i,

    output logic      cmd_valid_o,
    output chan_cmd_t cmd_o
);

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned ViewDepth = 2 ** IndexW;

  logic cmd_start;
  logic cmd_stop;
  logic cmd_sec;
  logic cmd_handover;
  logic issue_now;
  logic split;
  chan_cmd_t cmd_now;
  logic cmd_valid_q;
  chan_cmd_t cmd_q;
  logic follow_q;
  chan_cmd_t follow_cmd_q;
  logic [NumChannels-1:0] refused_q;
  logic [ViewDepth-1:0] refused_view;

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

  assign cmd_start = bits_i[CmdBitStart];
  assign cmd_stop = bits_i[CmdBitStop];
  assign cmd_sec = bits_i[CmdBitSecData] || bits_i[CmdBitSecPilot];
  assign cmd_handover = bits_i[CmdBitHandover];
  assign issue_now = command_i && (cmd_start || cmd_stop || cmd_sec);

  // Start or stop first, then a correction written with it
  always_comb begin
    cmd_now = '0;
    if (cmd_start || cmd_stop) begin
      cmd_now.op = cmd_start ? CmdStart : CmdStop;
      cmd_now.chan = chan_i;
      cmd_now.gen = new_gen_i;
      cmd_now.start_index = start_i.start_index;
      cmd_now.carr_freq = start_i.carr_freq;
      cmd_now.carr_rate = start_i.carr_rate;
      cmd_now.code_freq = start_i.code_freq;
      cmd_now.chip = start_i.chip;
      cmd_now.code_frac = start_i.code_frac;
      cmd_now.data = start_i.data;
      cmd_now.pilot = start_i.pilot;
      cmd_now.track = track_i;
    end else begin
      cmd_now = sec_command(chan_i, gen_i, sec_data_i, sec_pilot_i, bits_i[CmdBitSecData],
                            bits_i[CmdBitSecPilot]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q <= '0;
      follow_q <= 1'b0;
      follow_cmd_q <= '0;
    end else begin
      cmd_valid_q <= issue_now || follow_q || handover_gnt_i || (aid_take_i && aid_running_i);
      if (issue_now) cmd_q <= cmd_now;
      else if (follow_q) cmd_q <= follow_cmd_q;
      else if (handover_gnt_i) cmd_q <= handover_cmd_i;
      else if (aid_take_i && aid_running_i) cmd_q <= aid_cmd_i;
      follow_q <= execute_i && split;
      if (execute_i) begin
        follow_cmd_q <= sec_command(
            chan_i,
            new_gen_i,
            sec_data_i,
            sec_pilot_i,
            bits_i[CmdBitSecData],
            bits_i[CmdBitSecPilot]
        );
      end
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;
  assign split = issue_now && cmd_sec && (cmd_start || cmd_stop);
  assign split_o = split;
  assign follow_o = follow_q;
  assign host_cmd_o = issue_now && (cmd_start || cmd_stop);
  assign handover_write_o = command_i && cmd_handover;

  // Handover refusals shown in STATUS until the next start, stop or handover
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if ((host_cmd_o || handover_write_o) && chan_i == ChanW'(c)) refused_q[c] <= 1'b0;
        if (handover_refused_i && handover_target_i == ChanW'(c)) refused_q[c] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < ViewDepth; c++) begin : g_view
    if (c < NumChannels) begin : g_chan
      assign refused_view[c] = refused_q[c];
    end else begin : g_pad
      assign refused_view[c] = 1'b0;
    end
  end

  assign refused_o = refused_view[chan_i[IndexW-1:0]];

  `LGN_ASSERT(a_cmd_pulse, cmd_valid_o |=> !cmd_valid_o || $past
                           (follow_q || handover_gnt_i || aid_take_i))
  `LGN_ASSERT(a_cmd_chan, cmd_valid_o |-> (32'(cmd_o.chan) < NumChannels))
  `LGN_ASSERT_NEVER(a_cmd_collision, (issue_now || follow_q) && (handover_gnt_i || aid_take_i))
  `LGN_ASSERT_NEVER(a_handover_aid, handover_gnt_i && aid_take_i)
  `LGN_ASSERT(a_follow_after_issue, follow_q |-> $past(issue_now))

endmodule
