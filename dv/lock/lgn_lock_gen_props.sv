// Generation properties of lgn_lock, bound into the lock testbench
`include "lgn_prop.svh"

module lgn_lock_gen_props
  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import lgn_lock_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          cmd_valid_i,
    input chan_cmd_t     cmd_i,
    input logic          epoch_valid_i,
    input epoch_obs_t    epoch_obs_i,
    input logic          itv_valid_i,
    input interval_obs_t itv_obs_i,
    input logic          hold_take_i,
    input hold_result_t  hold_i,

    // Row writes of the two pipelines and their fresh marks
    input logic                   epoch_row_we_i,
    input lock_item_t             epoch_row_item_i,
    input logic                   prompt_we_i,
    input lock_item_t             prompt_item_i,
    input logic [NumChannels-1:0] epoch_fresh_i,
    input logic                   mode_row_we_i,
    input chan_t                  mode_row_chan_i,
    input gen_t                   mode_row_gen_i,
    input logic [NumChannels-1:0] mode_fresh_i,
    input logic                   sec_request_i,
    input lock_item_t             sec_request_item_i,

    // Results taken into the flags and events, and sync requests
    input logic          epoch_take_i,
    input epoch_result_t epoch_res_i,
    input logic          itv_take_i,
    input itv_result_t   itv_res_i,
    input lock_events_t  epoch_events_i,
    input lock_events_t  itv_events_i,
    input logic          sync_push_i,
    input sync_event_t   sync_event_i,

    // Outputs
    input logic         gain_status_valid_o,
    input gain_status_t gain_status_o,
    input logic         mode_valid_o,
    input mode_event_t  mode_o,
    input logic         step_valid_o,
    input freq_step_t   step_o,

    // The unit's own channel table
    input chan_state_t [NumChannels-1:0] table_i
);

  localparam int unsigned FlightW = 5;
  localparam logic [FlightW-1:0] Flight = FlightW'(26);

  // Generation and running bit of every channel from its last start or stop
  gen_t [NumChannels-1:0] gen_q, gen_before_q;
  logic [NumChannels-1:0] running_q, running_before_q;
  logic clear;
  logic [AddrW-1:0] clear_chan;

  assign clear = cmd_valid_i && 32'(cmd_i.chan) < NumChannels && (cmd_i.op == CmdStart || cmd_i.op == CmdStop);
  assign clear_chan = cmd_i.chan[AddrW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      running_q <= '0;
      gen_before_q <= '0;
      running_before_q <= '0;
    end else begin
      gen_before_q <= gen_q;
      running_before_q <= running_q;
      if (clear) begin
        gen_q[clear_chan] <= cmd_i.gen;
        running_q[clear_chan] <= (cmd_i.op == CmdStart);
      end
    end
  end

  // The command of the cycle before, for the fresh marks
  logic clear_q;
  logic [AddrW-1:0] clear_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
      clear_chan_q <= '0;
    end else begin
      clear_q <= clear;
      clear_chan_q <= clear_chan;
    end
  end

  // The proof's induction invariant: the unit's table follows the commands,
  // and every write and output is checked against it
  logic [NumChannels-1:0] table_ok;

  for (genvar c = 0; c < NumChannels; c++) begin : g_table
    assign table_ok[c] = table_i[c].gen == gen_q[c] && table_i[c].running == running_q[c];
  end

  `LGN_PROP(p_table, &table_ok)

  function automatic logic current(chan_t chan, gen_t gen);
    return 32'(chan) < NumChannels && running_q[chan[AddrW-1:0]] && gen_q[chan[AddrW-1:0]] == gen;
  endfunction

  // Current and not ended by a command of the same cycle
  function automatic logic held(chan_t chan, gen_t gen);
    return current(chan, gen) && !(clear && clear_chan == chan[AddrW-1:0]);
  endfunction

  function automatic logic current_before(chan_t chan, gen_t gen);
    return 32'(chan) < NumChannels && running_before_q[chan[AddrW-1:0]] &&
           gen_before_q[chan[AddrW-1:0]] == gen;
  endfunction

  // The properties sample these flags, because a function called in a
  // property would read the shadow after the clock edge
  logic epoch_row_ok, prompt_ok, mode_row_ok, sec_request_ok, epoch_take_ok, itv_take_ok, sync_push_ok;
  logic gain_status_ok, mode_event_ok, hold_take_ok, step_ok;

  assign epoch_row_ok = current(epoch_row_item_i.chan, epoch_row_item_i.gen);
  assign prompt_ok = current(prompt_item_i.chan, prompt_item_i.gen);
  assign mode_row_ok = current(mode_row_chan_i, mode_row_gen_i);
  assign sec_request_ok = current(sec_request_item_i.chan, sec_request_item_i.gen);
  assign epoch_take_ok = held(epoch_res_i.chan, epoch_res_i.gen);
  assign itv_take_ok = held(itv_res_i.chan, itv_res_i.gen);
  assign sync_push_ok = current(sync_event_i.chan, sync_event_i.gen);
  assign gain_status_ok = current_before(gain_status_o.chan, gain_status_o.gen);
  assign mode_event_ok = current_before(mode_o.chan, mode_o.gen);
  assign hold_take_ok = held(hold_i.chan, hold_i.gen);
  assign step_ok = current_before(step_o.chan, step_o.gen);

  // A row is written for the current generation only. A start or stop of
  // the same cycle marks the row fresh, which discards the write.
  `LGN_PROP(p_epoch_row, !epoch_row_we_i || epoch_row_ok)
  `LGN_PROP(p_prompt_row, !prompt_we_i || prompt_ok)
  `LGN_PROP(p_mode_row, !mode_row_we_i || mode_row_ok)
  `LGN_PROP(p_fresh, !clear_q || (epoch_fresh_i[clear_chan_q] && mode_fresh_i[clear_chan_q]))

  // A secondary decision is kept for the channel's next epoch
  `LGN_PROP(p_sec_request, !sec_request_i || sec_request_ok)

  // Flags, C/N0 and events take nothing that a command of the cycle ends
  `LGN_PROP(p_epoch_take, !epoch_take_i || epoch_take_ok)
  `LGN_PROP(p_itv_take, !itv_take_i || itv_take_ok)
  `LGN_PROP(p_epoch_events, epoch_events_i == '0 || epoch_take_ok)
  `LGN_PROP(p_itv_events, itv_events_i == '0 || itv_take_ok)

  // A hold result sets the hold state of the current generation only
  `LGN_PROP(p_hold_take, !hold_take_i || hold_take_ok)

  // A sync request enters the queue for the current generation and carries
  // it. Tracking drops an event that a later command has ended.
  `LGN_PROP(p_sync_push, !sync_push_i || sync_push_ok)

  // Outputs carry the generation of the cycle before they leave
  `LGN_PROP(p_gain_status, !gain_status_valid_o || gain_status_ok)
  `LGN_PROP(p_mode_event, !mode_valid_o || mode_event_ok)

  // A false-lock step leaves in the cycle after the interval result that
  // asks for it, with that result's channel and generation
  logic itv_step_q;
  freq_step_t itv_step_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itv_step_q <= 1'b0;
      itv_step_event_q <= '0;
    end else begin
      itv_step_q <= itv_take_i && itv_res_i.fl_step;
      itv_step_event_q <= '{chan: itv_res_i.chan, gen: itv_res_i.gen, down: itv_res_i.step_down};
    end
  end

  `LGN_PROP(p_step_result, step_valid_o == itv_step_q && (!step_valid_o || step_o == itv_step_event_q))
  `LGN_PROP(p_step, !step_valid_o || step_ok)

  // Steps leave for adaptive channels only, and an adaptive channel never
  // keeps a strong false lock. These hold in the testbench only, because
  // their induction would need invariants of the interval results in flight.
`ifndef FORMAL
  logic [NumChannels-1:0] adaptive_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) adaptive_before_q <= '0;
    else for (int unsigned c = 0; c < NumChannels; c++) adaptive_before_q[c] <= table_i[c].adaptive;
  end

  `LGN_PROP(p_step_adaptive, !step_valid_o || adaptive_before_q[step_o.chan[AddrW-1:0]])

  logic [NumChannels-1:0] strong_adaptive;

  for (genvar c = 0; c < NumChannels; c++) begin : g_strong
    assign strong_adaptive[c] = table_i[c].adaptive && table_i[c].fl_strong;
  end

  `LGN_PROP(p_strong_host, strong_adaptive == '0)
`endif

  // Commands that meet an observation of their channel in flight, counted
  // for the tests
  logic [NumChannels-1:0][FlightW-1:0] epoch_flight_q, itv_flight_q;
  int unsigned epoch_hits_q, itv_hits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_flight_q <= '0;
      itv_flight_q <= '0;
      epoch_hits_q <= 0;
      itv_hits_q <= 0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (epoch_flight_q[c] != '0) epoch_flight_q[c] <= epoch_flight_q[c] - 1'b1;
        if (itv_flight_q[c] != '0) itv_flight_q[c] <= itv_flight_q[c] - 1'b1;
      end
      if (epoch_valid_i && 32'(epoch_obs_i.chan) < NumChannels) epoch_flight_q[epoch_obs_i.chan[AddrW-1:0]] <= Flight;
      if (itv_valid_i && 32'(itv_obs_i.chan) < NumChannels) itv_flight_q[itv_obs_i.chan[AddrW-1:0]] <= Flight;
      if (clear && epoch_flight_q[clear_chan] != '0) epoch_hits_q <= epoch_hits_q + 1;
      if (clear && itv_flight_q[clear_chan] != '0) itv_hits_q <= itv_hits_q + 1;
    end
  end

endmodule

`ifndef FORMAL
bind lgn_lock lgn_lock_gen_props #(
    .NumChannels(NumChannels)
) u_lock_gen_props (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cmd_valid_i        (cmd_valid_i),
    .cmd_i              (cmd_i),
    .epoch_valid_i      (epoch_valid_i),
    .epoch_obs_i        (epoch_obs_i),
    .itv_valid_i        (itv_valid_i),
    .itv_obs_i          (itv_obs_i),
    .hold_take_i        (hold_take),
    .hold_i             (hold_i),
    .epoch_row_we_i     (u_epoch.row_we),
    .epoch_row_item_i   (u_epoch.item_q[7]),
    .prompt_we_i        (u_epoch.prompt_we),
    .prompt_item_i      (u_epoch.item_q[1]),
    .epoch_fresh_i      (u_epoch.fresh_q),
    .mode_row_we_i      (u_mode.row_we),
    .mode_row_chan_i    (u_mode.item_q[11].chan),
    .mode_row_gen_i     (u_mode.item_q[11].gen),
    .mode_fresh_i       (u_mode.fresh_q),
    .sec_request_i      (u_epoch.u_sec.decide_i && (u_epoch.u_sec.sec_found10_q || u_epoch.u_sec.sec_lost10_q)),
    .sec_request_item_i (u_epoch.item_q[10]),
    .epoch_take_i       (epoch_take),
    .epoch_res_i        (epoch_res),
    .itv_take_i         (itv_take),
    .itv_res_i          (itv_res),
    .epoch_events_i     (epoch_events),
    .itv_events_i       (itv_events),
    .sync_push_i        (sync_push),
    .sync_event_i       (sync_push_event),
    .gain_status_valid_o(gain_status_valid_o),
    .gain_status_o      (gain_status_o),
    .mode_valid_o       (mode_valid_o),
    .mode_o             (mode_o),
    .step_valid_o       (step_valid_o),
    .step_o             (step_o),
    .table_i            (state_q)
);
`endif
