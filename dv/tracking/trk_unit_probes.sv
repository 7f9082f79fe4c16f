// Probes on the ports of the gain and lock units inside lgn_tracking

module trk_gain_probe
  import lgn_pkg::*;
  import lgn_track_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         status_valid_i,
    input gain_status_t status_i,
    input logic         result_valid_o,
    input gain_result_t result_o,
    input logic         result_ready_i
);

  longint cycle = 0;

  // The rows of the bench without probes run on this model too, with the
  // probes switched off by +NO_UNIT_PROBES
  bit active = !$test$plusargs("NO_UNIT_PROBES");

  initial trk_probe_pkg::gain_bound = active;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (active && rst_ni && result_valid_o && result_ready_i)
      trk_probe_pkg::results.push_back('{cycle: cycle, result: result_o});
    if (active && rst_ni && status_valid_i)
      trk_probe_pkg::statuses.push_back('{cycle: cycle, status: status_i});
  end

endmodule

module trk_lock_probe
  import lgn_pkg::*;
  import lgn_track_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        mode_valid_o,
    input mode_event_t mode_o,
    input logic        sync_valid_o,
    input sync_event_t sync_o,
    input logic        sync_ready_i,
    input logic        step_valid_o,
    input freq_step_t  step_o
);

  longint cycle = 0;

  bit active = !$test$plusargs("NO_UNIT_PROBES");

  initial trk_probe_pkg::lock_bound = active;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (active && rst_ni && mode_valid_o)
      trk_probe_pkg::modes.push_back('{cycle: cycle, event_word: mode_o});
    if (active && rst_ni && sync_valid_o && sync_ready_i)
      trk_probe_pkg::syncs.push_back('{cycle: cycle, event_word: sync_o});
    if (active && rst_ni && step_valid_o)
      trk_probe_pkg::steps.push_back('{cycle: cycle, step: step_o});
  end

endmodule

bind lgn_gain trk_gain_probe gain_probe (.*);
bind lgn_lock trk_lock_probe lock_probe (.*);
