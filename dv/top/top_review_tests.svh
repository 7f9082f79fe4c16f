// Top-level tests of the review fixes in the channel path, included in tb_top

// START refused while CFG or CODE_LEN still hold their reset values
task automatic start_refused(int c, string why);
  logic [1:0] resp;
  host.write(RegionChannel + 20'(c * 'h100) + 20'h88, 32'h1, resp);
  results.check(resp == AxiSlvErr, $sformatf(
                "chan %0d: START with %s answered %0d, expected SLVERR", c, why, resp));
  check_status(c, 0, 0);
endtask

task automatic test_start_unconfigured();
  lgn_code code;
  lgn_signal s;
  lgn_chan_setup setup, other;
  lgn_reg_write_t writes[$];
  longint start;
  int c, d;
  c = 12;
  d = 45;
  bring_up();
  code = lgn_ca_codes::make(3, 63);
  s = add_signal("g03", 0, code, null, 700.0, 0.0, Cn0);
  start = future_index(4000);
  place_signal(s, start, 0.0);
  setup = follow(s, c, start);
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  other = follow(s, d, start);
  lgn_scenario::set_comp(other.comp[0], code, 0, 0);
  other.compute_start_states();

  // start parameters alone, then CFG alone, then CODE_LEN alone on a second channel
  setup.start_writes(writes);
  host.write_list(writes);
  start_refused(c, "CFG and CODE_LEN at reset");
  host.write_ok(setup.base() + 20'h00, {11'd0, 5'(setup.very_early), 3'd0, 5'(setup.early), 8'd0});
  start_refused(c, "CODE_LEN at reset");
  host.write_ok(other.base() + 20'h04, 32'(other.code_len));
  start_refused(d, "CFG at reset");

  // a refused START leaves the channel configurable and startable
  configure(setup);
  start_channel(setup);
  wait_index(start + longint'(4.5 * epoch_samples(0, 63)));
  check_status(c, 2, 1);
  check_dump_count(c, 4);

  // reset brings the refusal back
  stop_channel(c);
  wait_samples(200);
  feed_models(raw_count);
  drain_models_before_reset();
  bring_up();
  start_refused(c, "CFG and CODE_LEN at reset after a reset");
  start_refused(d, "CFG and CODE_LEN at reset after a reset");
  wait_samples(500);
endtask

// Compare what the models hold, then start them again from reset
task automatic drain_models_before_reset();
  repeat (8 * 300) @(posedge clk);
  feed_models(raw_count);
  foreach (models[k]) begin
    results.check(got[k].size() == 0, $sformatf(
                  "chan %0d: %0d dumps not expected before the reset", k, got[k].size()));
    results.check(models[k].expected.size() == 0, $sformatf(
                  "chan %0d: %0d expected dumps never came before the reset",
                  k,
                  models[k].expected.size()
                  ));
  end
  results.check(expected_cmds.size() == 0, $sformatf(
                "%0d commands never reached the banks before the reset", expected_cmds.size()));
  strobes_on = 0;
  @(posedge clk);
  foreach (if_word[b]) if_word[b] = 0;
  reset_models();
endtask

// Host secondary corrections seen on each of the last 80 samples of an epoch: every dump's
// secondary bit is the code bit of the index it reports
localparam int SecEdgeSpan = 80;
int sec_watch_chan = -1;
bit sec_watch_bits[2][];
int unsigned sec_watch_dumps;

always @(posedge clk)
  if (rst_n && sec_watch_chan >= 0 && u_dut.u_core.dump_valid && u_dut.u_core.dump_ready &&
      u_dut.u_core.dump.chan == sec_watch_chan && !u_dut.u_core.dump.partial) begin
    comp_dump_t comp[2];
    comp[0] = u_dut.u_core.dump.data;
    comp[1] = u_dut.u_core.dump.pilot;
    sec_watch_dumps++;
    for (int k = 0; k < 2; k++)
    results.check(comp[k].sec_index < sec_watch_bits[k].size() &&
                  comp[k].sec_chip == sec_watch_bits[k][comp[k].sec_index], $sformatf(
                  "dump at %0d: %s secondary bit %0b with index %0d",
                  u_dut.u_core.dump.index,
                  (k == 0) ? "data" : "pilot",
                  comp[k].sec_chip,
                  comp[k].sec_index
                  ));
  end

task automatic test_sec_correct_edge();
  lgn_code data, pilot;
  lgn_chan_setup setup;
  longint start, halted, applied, lead_apply, seen;
  int hits[SecEdgeSpan];
  int c;
  c = 50;
  bring_up();
  host.max_delay = 0;
  data  = lgn_memory_codes::make("sd", 8, 0, rng);
  pilot = lgn_memory_codes::make("sp", 8, 1, rng);
  data.sec_length = 40;
  data.sec = new[40];
  foreach (data.sec[k]) data.sec[k] = rng.coin(0.5);
  pilot.sec_length = 100;
  pilot.sec = new[100];
  foreach (pilot.sec[k]) pilot.sec[k] = rng.coin(0.5);
  load_code(data, 'h710);
  load_code(pilot, 'h712);
  load_secondary(data, 'h714);
  load_secondary(pilot, 'h718);
  sec_watch_bits[0] = data.sec;
  sec_watch_bits[1] = pilot.sec;
  sec_watch_dumps = 0;
  watch_chan = c;

  start = future_index(300);
  setup = edge_setup(c, start);
  lgn_scenario::set_comp(setup.comp[0], data, 'h710, 'h714);
  lgn_scenario::set_comp(setup.comp[1], pilot, 'h712, 'h718);
  setup.comp[1].sec_index = 37;
  configure(setup);
  start_channel(setup);
  skip_command();
  sec_watch_chan = c;
  host.write_ok(setup.base() + 20'h8C, {6'd0, 10'd61, 6'd0, 10'd17});

  // calibration in mid-epoch
  expected_cmds.push_back(correct_cmd(c));
  edge_write(c, 32'h300, edge_end(start, 1) - 60, 0, halted, applied);
  model_action_at(c, applied - 1, 0, null, 2'b11, 17, 61);
  lead_apply = applied - 1 - (edge_end(start, 1) - 60);
  $display("corrections are seen %0d samples after the wait", lead_apply);

  // one correction per epoch, seen k samples before the epoch's last sample
  foreach (hits[k]) hits[k] = 0;
  for (int k = 0; k < SecEdgeSpan; k++) begin
    longint epoch_end;
    epoch_end = edge_end(start, 3 + k);
    expected_cmds.push_back(correct_cmd(c));
    edge_write(c, (k % 3 == 0) ? 32'h100 : (k % 3 == 1) ? 32'h200 : 32'h300, epoch_end - k,
               lead_apply, halted, applied);
    seen = applied - 1;
    model_action_at(c, seen, 0, null, (k % 3 == 0) ? 2'b01 : (k % 3 == 1) ? 2'b10 : 2'b11, 17,
                    61);
    if (epoch_end - seen >= 0 && epoch_end - seen < SecEdgeSpan) hits[epoch_end-seen]++;
  end
  wait_index(edge_end(start, 3 + SecEdgeSpan) + 20);
  host.max_delay = 3;
  foreach (hits[k])
  results.check(hits[k] == 1, $sformatf(
                "a correction was seen %0d samples before an epoch end %0d times, expected once",
                k,
                hits[k]
                ));
  results.check(sec_watch_dumps >= SecEdgeSpan, $sformatf(
                "%0d dumps checked for their secondary bit", sec_watch_dumps));
  sec_watch_chan = -1;
  check_dump_count(c, SecEdgeSpan);
endtask

task automatic run_review_test(string name, output bit handled);
  handled = 1;
  case (name)
    "top_start_unconfigured": test_start_unconfigured();
    "top_sec_correct_edge": test_sec_correct_edge();
    default: handled = 0;
  endcase
endtask
