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

task automatic run_review_test(string name, output bit handled);
  handled = 1;
  case (name)
    "top_start_unconfigured": test_start_unconfigured();
    default: handled = 0;
  endcase
endtask
