// Top-level testbench of lgn_gnss_top
module tb_top;
  import lgn_pkg::*;
  import lgn_dv_pkg::*;
  import lgn_dv_acq_pkg::*;

  localparam int unsigned NumChannels = 64;

  // Samples the model runs behind the front end, so that NCO updates seen on the
  // update stream reach it before their apply sample
  localparam longint ModelLag = 256;

  logic clk;
  logic rst_n;
  logic strobe;
  logic signed [3:0] l1_i, l1_q, l5_i, l5_q;
  logic irq;

  lgn_axil_if axil (
      .clk  (clk),
      .rst_n(rst_n)
  );
  lgn_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lgn_axis_if aid (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lgn_gnss_top u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .sample_strobe_i    (strobe),
      .l1_i_i             (l1_i),
      .l1_q_i             (l1_q),
      .l5_i_i             (l5_i),
      .l5_q_i             (l5_q),
      .s_axil_awaddr_i    (axil.awaddr),
      .s_axil_awprot_i    (axil.awprot),
      .s_axil_awvalid_i   (axil.awvalid),
      .s_axil_awready_o   (axil.awready),
      .s_axil_wdata_i     (axil.wdata),
      .s_axil_wstrb_i     (axil.wstrb),
      .s_axil_wvalid_i    (axil.wvalid),
      .s_axil_wready_o    (axil.wready),
      .s_axil_bresp_o     (axil.bresp),
      .s_axil_bvalid_o    (axil.bvalid),
      .s_axil_bready_i    (axil.bready),
      .s_axil_araddr_i    (axil.araddr),
      .s_axil_arprot_i    (axil.arprot),
      .s_axil_arvalid_i   (axil.arvalid),
      .s_axil_arready_o   (axil.arready),
      .s_axil_rdata_o     (axil.rdata),
      .s_axil_rresp_o     (axil.rresp),
      .s_axil_rvalid_o    (axil.rvalid),
      .s_axil_rready_i    (axil.rready),
      .m_axi_awid_o       (axi.awid),
      .m_axi_awaddr_o     (axi.awaddr),
      .m_axi_awlen_o      (axi.awlen),
      .m_axi_awsize_o     (axi.awsize),
      .m_axi_awburst_o    (axi.awburst),
      .m_axi_awcache_o    (axi.awcache),
      .m_axi_awprot_o     (axi.awprot),
      .m_axi_awvalid_o    (axi.awvalid),
      .m_axi_awready_i    (axi.awready),
      .m_axi_wdata_o      (axi.wdata),
      .m_axi_wstrb_o      (axi.wstrb),
      .m_axi_wlast_o      (axi.wlast),
      .m_axi_wvalid_o     (axi.wvalid),
      .m_axi_wready_i     (axi.wready),
      .m_axi_bid_i        (axi.bid),
      .m_axi_bresp_i      (axi.bresp),
      .m_axi_bvalid_i     (axi.bvalid),
      .m_axi_bready_o     (axi.bready),
      .s_axis_aid_tdata_i (aid.tdata),
      .s_axis_aid_tvalid_i(aid.tvalid),
      .s_axis_aid_tready_o(aid.tready),
      .s_axis_aid_tlast_i (aid.tlast),
      .irq_o              (irq)
  );

  // Clock and cycle count
  longint cycle;
  longint watchdog_cycles;

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 3_000_000;
    wait (cycle >= watchdog_cycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog: %0d cycles without the test finishing", watchdog_cycles);
  end

  // Register answer bound, counted from the accepted request to RVALID or BVALID
  int unsigned read_wait;
  int unsigned write_wait;
  bit read_open;
  bit aw_taken;
  bit w_taken;
  int unsigned answer_wait_max;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open <= 0;
      aw_taken <= 0;
      w_taken <= 0;
      read_wait <= 0;
      write_wait <= 0;
    end else begin
      if (axil.arvalid && axil.arready) begin
        read_open <= 1;
        read_wait <= 0;
      end else if (axil.rvalid) read_open <= 0;
      else if (read_open) read_wait <= read_wait + 1;

      if (axil.bvalid) begin
        aw_taken <= 0;
        w_taken <= 0;
        write_wait <= 0;
      end else begin
        if (axil.awvalid && axil.awready) aw_taken <= 1;
        if (axil.wvalid && axil.wready) w_taken <= 1;
        if (aw_taken && w_taken) write_wait <= write_wait + 1;
      end
      if (read_open && read_wait > answer_wait_max) answer_wait_max <= read_wait;
      if (write_wait > answer_wait_max) answer_wait_max <= write_wait;
    end
  end

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_open && read_wait >= RegAnswerCycles))
  else $error("read not answered %0d cycles after its address", RegAnswerCycles);
  a_write_answered :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_wait >= RegAnswerCycles))
  else $error("write not answered %0d cycles after its address and data", RegAnswerCycles);

  `include "lgn_dv_aid_stream.svh"

  // Environment
  lgn_checker results;
  lgn_rng rng;
  lgn_front_end front_end;
  lgn_cram_shadow cram;
  lgn_chan_model models[NumChannels];
  lgn_cond_model conditioning[LgnNumBands];
  lgn_axil_master host;
  lgn_axi_mem memory;
  lgn_aid_stream aid_stream;
  gen_t generation[NumChannels];
  lgn_chan_setup programmed[NumChannels];  // configuration last written, which a start uses
  longint if_word[LgnNumBands];

  epoch_dump_t got[NumChannels][$];
  int unsigned dumps_matched[NumChannels];
  int unsigned dumps_total;
  int unsigned updates_seen;
  int unsigned mismatch_prints;
  bit compare_values;
  bit check_stale;
  real prompt_sum[NumChannels];
  int unsigned prompt_count[NumChannels];

  // dumps of a channel whose index lies in the window are compared without their values
  longint header_only_from[NumChannels];
  longint header_only_to[NumChannels];

  lgn_model_action model_actions[$];

  // expected dumps kept for the dump record checks
  lgn_dump_exp record_expected[NumChannels][$];

  // candidate models of one channel whose start sample the specification leaves open
  lgn_chan_model candidates[$];
  int candidate_chan;
  lgn_reg_write_t restart_writes[$];

  // code RAM rewrite that the model takes at a given sample
  longint swap_index;
  int swap_chan;
  int swap_comp;
  bit swap_chips[];

  // Conditioned L1 samples kept for the acquisition model from sample index acq_cond_first
  bit acq_record;
  longint acq_cond_first;
  int acq_cond_i[$];
  int acq_cond_q[$];

  // Strobe, front end and model feed
  bit strobes_on;
  int strobe_shift;  // added once to the next strobe interval
  longint raw_count;
  longint strobe_cycles[$];
  longint model_count;
  longint index_offset;  // raw sample k is sample index k - index_offset

  initial begin
    strobe = 0;
    l1_i   = '0;
    l1_q   = '0;
    l5_i   = '0;
    l5_q   = '0;
  end

  task automatic strobe_loop();
    int gap;
    logic signed [3:0] in_i[LgnNumBands];
    logic signed [3:0] in_q[LgnNumBands];
    forever begin
      if (!strobes_on) begin
        @(posedge clk);
        strobe <= 0;
        continue;
      end
      front_end.next(in_i, in_q);
      strobe <= 1;
      strobe_cycles.push_back(cycle);
      l1_i <= in_i[0];
      l1_q <= in_q[0];
      l5_i <= in_i[1];
      l5_q <= in_q[1];
      raw_count = front_end.count;
      @(posedge clk);
      strobe <= 0;
      gap = 8 + strobe_shift;
      strobe_shift = 0;
      repeat (gap - 1) @(posedge clk);
      feed_models(raw_count - ModelLag);
    end
  endtask

  function automatic void feed_models(longint upto);
    logic signed [3:0] in_i[LgnNumBands];
    logic signed [3:0] in_q[LgnNumBands];
    while (model_count < upto) begin
      for (int b = 0; b < LgnNumBands; b++)
      conditioning[b].step(front_end.hist_i[b][model_count], front_end.hist_q[b][model_count],
                           in_i[b], in_q[b]);
      if (acq_record) begin
        acq_cond_i.push_back(int'(in_i[0]));
        acq_cond_q.push_back(int'(in_q[0]));
      end
      while (model_actions.size() > 0 && model_actions[0].index <= model_count - index_offset) begin
        lgn_model_action action;
        action = model_actions.pop_front();
        if (action.aid) models[action.chan].take_aid(action.terms, action.gen);
        else if (action.capture) models[action.chan].arm_capture(action.index + 1, action.gen);
        else if (action.correct != 0) begin
          if (action.correct[0]) models[action.chan].host_correct(0, action.amount_data);
          if (action.correct[1]) models[action.chan].host_correct(1, action.amount_pilot);
        end else if (action.stop) models[action.chan].stop(action.gen);
        else models[action.chan].arm(action.setup, action.gen);
      end
      if (swap_chan >= 0 && model_count - index_offset == swap_index) begin
        models[swap_chan].primary[swap_comp] = swap_chips;
        models[swap_chan].first_epoch[swap_comp] = swap_chips;
        swap_chan = -1;
      end
      // a model neither armed nor running has nothing to do on a sample
      foreach (models[c])
      if (models[c].armed || models[c].running)
        models[c].process(model_count - index_offset, in_i, in_q);
      foreach (candidates[k]) candidates[k].process(model_count - index_offset, in_i, in_q);
      model_count++;
    end
    compare_all();
  endfunction

  // Commands expected on the command stream, and tracking's view of each channel
  chan_cmd_t expected_cmds[$];
  gen_t tracking_gen[NumChannels];
  bit tracking_running[NumChannels];
  int unsigned expected_stale;
  int unsigned cmds_seen;
  bit defer_start[NumChannels];
  chan_cmd_t optional_cmds[$];  // a command the specification allows but does not require
  bit capture_open[NumChannels];  // a handover's captures of this source, checked by count
  gen_t capture_gen[NumChannels];
  chan_cmd_t deferred_starts[$];

  function automatic chan_cmd_t start_cmd(lgn_chan_setup setup, gen_t gen);
    chan_cmd_t cmd;
    cmd = '0;
    cmd.op = CmdStart;
    cmd.chan = chan_t'(setup.chan);
    cmd.gen = gen;
    cmd.start_index = setup.start_index;
    cmd.carr_freq = CarrFreqW'(setup.carr_freq);
    cmd.carr_rate = CarrRateW'(setup.carr_rate);
    cmd.code_freq = CodeFreqW'(setup.code_freq);
    cmd.chip = ChipW'(setup.chip);
    cmd.code_frac = CodeFracW'(setup.code_frac);
    cmd.data.state_a = LfsrW'(setup.comp[0].start_state_a);
    cmd.data.state_b = LfsrW'(setup.comp[0].start_state_b);
    cmd.data.count_a = ChipW'(setup.comp[0].start_count_a);
    cmd.data.sec_index = SecIndexW'(setup.comp[0].sec_index);
    cmd.pilot.state_a = LfsrW'(setup.comp[1].start_state_a);
    cmd.pilot.state_b = LfsrW'(setup.comp[1].start_state_b);
    cmd.pilot.count_a = ChipW'(setup.comp[1].start_count_a);
    cmd.pilot.sec_index = SecIndexW'(setup.comp[1].sec_index);
    return cmd;
  endfunction

  function automatic bit same_cmd(chan_cmd_t seen, chan_cmd_t want);
    if (seen.op != want.op || seen.chan != want.chan || seen.gen != want.gen) return 0;
    if (want.op == CmdAid) return seen.aid.on == want.aid.on && (!want.aid.on || seen.aid == want.aid);
    if (want.op != CmdStart) return 1;
    return seen.start_index == want.start_index && seen.carr_freq == want.carr_freq &&
        seen.carr_rate == want.carr_rate && seen.code_freq == want.code_freq &&
        seen.chip == want.chip && seen.code_frac == want.code_frac && seen.data == want.data &&
        seen.pilot == want.pilot;
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_dut.u_core.cmd_valid) begin
      chan_cmd_t seen;
      seen = u_dut.u_core.cmd;
      cmds_seen++;
      // commands of one channel keep their order, channels may interleave; a handover's
      // start is checked once the model has taken the capture
      if (seen.op == CmdStart && defer_start[seen.chan]) deferred_starts.push_back(seen);
      else if (optional_cmds.size() > 0 && same_cmd(seen, optional_cmds[0]))
        optional_cmds.delete(0);
      else if (seen.op == CmdCapture && capture_open[seen.chan])
        results.check(seen.gen == capture_gen[seen.chan], $sformatf(
                      "capture of chan %0d gen %0d, expected gen %0d", seen.chan, seen.gen,
                      capture_gen[seen.chan]));
      else begin
        int found;
        found = -1;
        foreach (expected_cmds[k]) if (found < 0 && expected_cmds[k].chan == seen.chan) found = k;
        if (found < 0)
          results.fail($sformatf("command %s for chan %0d not expected", seen.op.name(), seen.chan
                       ));
        else begin
          chan_cmd_t want;
          want = expected_cmds[found];
          expected_cmds.delete(found);
          results.check(same_cmd(seen, want), $sformatf(
                        "command %s chan %0d gen %0d, expected %s chan %0d gen %0d",
                        seen.op.name(),
                        seen.chan,
                        seen.gen,
                        want.op.name(),
                        want.chan,
                        want.gen
                        ));
        end
      end
      if (seen.op inside {CmdStart, CmdStop}) begin
        tracking_gen[seen.chan] = seen.gen;
        tracking_running[seen.chan] = (seen.op == CmdStart);
      end
    end
  end

  // Dump and update monitors
  longint dump_seen[longint];
  longint update_latency_max;
  bit expect_updates;

  function automatic longint dump_key(chan_t chan, gen_t gen, sample_index_t index);
    return (longint'(chan) << 56) | (longint'(gen) << 48) | longint'(index[47:0]);
  endfunction

  // Cycle of the strobe that brought sample `index`
  function automatic longint sample_cycle(sample_index_t index);
    longint raw;
    raw = longint'(index) + index_offset;
    return (raw >= 0 && raw < strobe_cycles.size()) ? strobe_cycles[raw] : cycle;
  endfunction

  epoch_dump_t held_dump;
  bit held_valid;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_core.dump_valid && u_dut.u_core.dump_ready) begin
      got[u_dut.u_core.dump.chan].push_back(u_dut.u_core.dump);
      dumps_total++;
      dump_seen[dump_key(u_dut.u_core.dump.chan, u_dut.u_core.dump.gen, u_dut.u_core.dump.index)] =
          sample_cycle(u_dut.u_core.dump.index);
      if (!u_dut.u_core.dump.partial &&
          (u_dut.u_core.dump.gen != tracking_gen[u_dut.u_core.dump.chan] ||
           !tracking_running[u_dut.u_core.dump.chan]))
        expected_stale++;
    end
    if (rst_n && u_dut.u_core.update_valid) begin
      nco_update_t update;
      longint key;
      update = u_dut.u_core.update;
      updates_seen++;
      models[update.chan].take_update(update);
      // an update answers a dump of its channel and generation, 80 samples ahead
      key = dump_key(update.chan, update.gen, update.apply_index - UpdateDelaySamples);
      if (!dump_seen.exists(key))
        results.fail($sformatf(
                     "update for chan %0d gen %0d applies at %0d, no dump at %0d",
                     update.chan,
                     update.gen,
                     update.apply_index,
                     update.apply_index - UpdateDelaySamples
                     ));
      else begin
        longint latency;
        latency = cycle - dump_seen[key];
        if (latency > update_latency_max) update_latency_max = latency;
      end
    end
    if (rst_n && held_valid && !$isunknown(u_dut.u_core.dump_valid))
      if (u_dut.u_core.dump !== held_dump) results.fail("dump changed while valid and not taken");
    held_valid <= rst_n && u_dut.u_core.dump_valid && !u_dut.u_core.dump_ready;
    held_dump  <= u_dut.u_core.dump;
  end

  function automatic bit same_header(epoch_dump_t a, epoch_dump_t b);
    return a.chan == b.chan && a.gen == b.gen && a.index == b.index && a.epoch == b.epoch &&
        a.partial == b.partial && a.data == b.data && a.pilot == b.pilot && a.aid_on == b.aid_on &&
        a.aid_freq == b.aid_freq && a.aid_rate == b.aid_rate;
  endfunction

  function automatic void compare_dump(epoch_dump_t seen, lgn_dump_exp want, bit values);
    bit ok;
    string text;
    ok = !$isunknown(seen) && same_header(seen, want.dump);
    if (values)
      for (int t = 0; t < NumTaps; t++)
      if (want.defined[t] && seen.acc[t] !== want.dump.acc[t]) ok = 0;
    results.check(ok, $sformatf("dump of %s", want.describe()));
    if (!ok && mismatch_prints < 10) begin
      mismatch_prints++;
      $display(
          "  seen: chan %0d gen %0d index %0d epoch %0d partial %0b data %p pilot %p aid %0b/%0d/%0d",
          seen.chan, seen.gen, seen.index, seen.epoch, seen.partial, seen.data, seen.pilot,
          seen.aid_on, seen.aid_freq, seen.aid_rate);
      $display("  want: aid %0b/%0d/%0d", want.dump.aid_on, want.dump.aid_freq, want.dump.aid_rate);
      $display("  want: data %p pilot %p", want.dump.data, want.dump.pilot);
      for (int t = 0; t < NumTaps; t++) begin
        text = want.defined[t] ? "" : " (not defined)";
        $display("  tap %2d seen %8d %8d want %8d %8d%s", t, seen.acc[t].i, seen.acc[t].q,
                 want.dump.acc[t].i, want.dump.acc[t].q, text);
      end
    end
  endfunction

  // The dumps of the candidate channel must equal those of at least one candidate
  function automatic void check_candidates(longint settled);
    int unsigned alive;
    int c;
    c = candidate_chan;
    alive = 0;
    foreach (candidates[k]) begin
      bit ok;
      int unsigned compared;
      ok = 1;
      compared = 0;
      for (int d = 0; d < candidates[k].expected.size(); d++) begin
        lgn_dump_exp want;
        want = candidates[k].expected[d];
        if (want.dump.index > settled) break;
        if (d >= got[c].size()) begin
          ok = 0;
          break;
        end
        if (!same_header(got[c][d], want.dump)) ok = 0;
        for (int t = 0; t < NumTaps; t++)
        if (want.defined[t] && got[c][d].acc[t] !== want.dump.acc[t]) ok = 0;
        compared++;
      end
      if (ok && compared > 0) begin
        alive++;
        dumps_matched[c] = compared;
        $display("chan %0d: dumps match a start at sample %0d", c, candidates[k].setup.start_index);
      end
    end
    results.check(alive > 0, $sformatf(
                  "chan %0d: no start sample explains the %0d dumps", c, got[c].size()));
    got[c].delete();
  endfunction

  function automatic void compare_all();
    foreach (models[c]) begin
      if (c == candidate_chan) continue;
      while (got[c].size() > 0 && models[c].expected.size() > 0) begin
        epoch_dump_t seen;
        lgn_dump_exp want;
        seen = got[c].pop_front();
        want = models[c].expected.pop_front();
        // a seen dump older than the expected one has no counterpart
        if (seen.index < want.dump.index && seen.gen == want.dump.gen) begin
          results.fail($sformatf(
                       "chan %0d: unexpected dump at index %0d (next expected %0d)",
                       c,
                       seen.index,
                       want.dump.index
                       ));
          models[c].expected.push_front(want);
          continue;
        end
        if (seen.index > want.dump.index && seen.gen == want.dump.gen) begin
          results.fail($sformatf("chan %0d: missing dump at index %0d", c, want.dump.index));
          got[c].push_front(seen);
          continue;
        end
        compare_dump(seen, want,
                     compare_values && !(want.dump.index >= header_only_from[c] &&
                                                     want.dump.index <= header_only_to[c]));
        dumps_matched[c]++;
        record_expected[c].push_back(want);
        if (!want.dump.partial && want.defined[TapDataP]) begin
          prompt_sum[c] += $sqrt(
              real'(seen.acc[TapDataP].i) ** 2 + real'(seen.acc[TapDataP].q) ** 2
          );
          prompt_count[c]++;
        end
      end
    end
  endfunction

  function automatic int unsigned model_stale_updates();
    int unsigned total;
    total = 0;
    foreach (models[c]) total += models[c].stale_updates;
    return (total > 65535) ? 65535 : total;
  endfunction

  // Expected dumps not yet seen must be recent; seen dumps must all be expected
  task automatic drain_and_finish(longint in_flight_samples = 200);
    repeat (8 * 300) @(posedge clk);
    feed_models(raw_count);
    if (candidate_chan >= 0) check_candidates(raw_count - index_offset - in_flight_samples);
    foreach (models[c]) begin
      for (int k = 0; k < got[c].size(); k++)
      results.fail(
          $sformatf(
          "chan %0d: dump at index %0d gen %0d was not expected", c, got[c][k].index, got[c][k].gen
          ));
      for (int k = 0; k < models[c].expected.size(); k++)
      if (models[c].expected[k].dump.index + in_flight_samples + index_offset < raw_count)
        results.fail($sformatf(
                     "chan %0d: expected dump %s never came", c, models[c].expected[k].describe()));
    end
    results.check(expected_cmds.size() == 0, $sformatf(
                  "%0d commands never reached the banks", expected_cmds.size()));
    // a channel runs with the open-loop set unless the test loads a gain set
    if (!expect_updates)
      results.check(updates_seen == 0, $sformatf(
                    "%0d NCO updates sent with the loop off", updates_seen));
    else
      $display(
          "longest time from the last sample of an epoch to its update: %0d cycles",
          update_latency_max
      );
    if (check_stale) begin
      host.read_expect(20'h050, (expected_stale > 65535) ? 65535 : expected_stale, 32'hFFFF);
      host.read_expect(20'h048, 0, 32'hFFFF);
      host.read_expect(20'h04C, model_stale_updates(), 32'hFFFF);
    end
    $display("dumps seen %0d, updates seen %0d, commands %0d, host writes %0d, reads %0d",
             dumps_total, updates_seen, cmds_seen, host.writes, host.reads);
    $display("longest register answer after the request was taken: %0d cycles", answer_wait_max);
    results.report();
    $finish;
  endtask

  // Reset and bring-up
  task automatic apply_reset(int cycles = 10);
    rst_n <= 0;
    host.idle();
    memory.idle();
    repeat (cycles) @(posedge clk);
    rst_n <= 1;
  endtask

  function automatic void reset_models();
    model_actions.delete();
    expected_cmds.delete();
    expected_stale = 0;
    foreach (conditioning[b]) conditioning[b] = new();
    foreach (models[c]) begin
      models[c] = new(c, cram);
      foreach (if_word[b]) models[c].if_word[b] = if_word[b];
      generation[c] = 0;
      programmed[c] = null;
      record_expected[c].delete();
      tracking_gen[c] = 0;
      tracking_running[c] = 0;
      got[c].delete();
      header_only_from[c] = -1;
      header_only_to[c] = -1;
      prompt_sum[c] = 0.0;
      prompt_count[c] = 0;
    end
  endfunction

  task automatic start_strobes();
    strobes_on = 1;
  endtask

  // Registers
  task automatic set_if(int band, real if_cps);
    longint word;
    word = lgn_band_info::word48(if_cps);
    if_word[band] = word;
    foreach (models[c]) models[c].if_word[band] = word;
    host.write_ok(20'h030 + 20'(8 * band), word[31:0]);
    host.write_ok(20'h034 + 20'(8 * band), {16'd0, word[47:32]});
  endtask

  task automatic configure(lgn_chan_setup setup);
    lgn_reg_write_t writes[$];
    setup.config_writes(writes);
    setup.start_writes(writes);
    host.write_list(writes);
    programmed[setup.chan] = setup;
  endtask

  // The model takes a start or stop at the sample on which the write completed
  function automatic void schedule(int c, bit stop, lgn_chan_setup setup);
    lgn_model_action action;
    action = new();
    action.index = raw_count - index_offset;
    action.chan = c;
    action.stop = stop;
    action.gen = generation[c];
    action.setup = setup;
    model_actions.push_back(action);
  endfunction

  // A start takes the start parameters of `setup` and the configuration last written
  task automatic start_channel(lgn_chan_setup setup, logic [31:0] command = 32'h1);
    int c;
    lgn_chan_setup effective;
    c = setup.chan;
    effective = new(c);
    effective.copy(setup);
    if (programmed[c] != null) begin
      lgn_chan_setup p;
      p = programmed[c];
      effective.band = p.band;
      effective.code_len = p.code_len;
      effective.early = p.early;
      effective.very_early = p.very_early;
      effective.code_ratio = p.code_ratio;
      effective.record_en = p.record_en;
      effective.comp = p.comp;
    end
    generation[c] = generation[c] + 1;
    expected_cmds.push_back(start_cmd(effective, generation[c]));
    host.write_ok(setup.base() + 20'h88, command);
    schedule(c, 0, effective);
  endtask

  task automatic stop_channel(int c);
    chan_cmd_t cmd;
    generation[c] = generation[c] + 1;
    cmd = '0;
    cmd.op = CmdStop;
    cmd.chan = chan_t'(c);
    cmd.gen = generation[c];
    expected_cmds.push_back(cmd);
    host.write_ok(RegionChannel + 20'(c * 'h100) + 20'h88, 32'h2);
    schedule(c, 1, null);
  endtask

  task automatic load_code(lgn_code code, int unsigned base);
    lgn_reg_write_t writes[$];
    cram.pack(base, code.chips, code.chip_count, writes);
    host.write_list(writes);
  endtask

  task automatic load_secondary(lgn_code code, int unsigned base);
    lgn_reg_write_t writes[$];
    cram.pack(base, code.sec, code.sec_length, writes);
    host.write_list(writes);
  endtask

  // Sample index a start can safely name: the present index plus `margin` samples
  function automatic longint future_index(longint margin);
    return raw_count - index_offset + margin;
  endfunction

  task automatic wait_samples(longint count);
    longint target;
    target = raw_count + count;
    while (raw_count < target) @(posedge clk);
  endtask

  task automatic wait_index(longint index);
    while (raw_count - index_offset < index) @(posedge clk);
  endtask

  task automatic read_status(int c, output logic [31:0] status);
    host.read_ok(RegionChannel + 20'(c * 'h100) + 20'hA0, status);
  endtask

  // Lock status bits that the tests predict. Phase and false lock, the mode
  // state and C/N0 come from the lock unit, which no model here covers.
  localparam logic [31:0] LoopStatusBits = 32'h00F8_FFF9;

  `include "top_tests.svh"
  `include "top_record_tests.svh"
  `include "top_loop_tests.svh"
  `include "top_review_tests.svh"
  `include "top_acq_tests.svh"
  `include "top_notch_tests.svh"
  `include "top_adaptive_tests.svh"
  `include "top_aid_tests.svh"
  `include "top_cn0_tests.svh"
  `include "top_false_lock_tests.svh"

  initial begin
    string test;
    longint unsigned seed;
    bit handled;
    if (!$value$plusargs("TEST=%s", test)) test = "top_open_loop";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    results = new();
    rng = new(seed * 64'h9E37_79B9_7F4A_7C15 + 7);
    front_end = new(seed + 101);
    cram = new();
    host = new(axil, rng, results);
    memory = new(axi, rng, results);
    aid_stream = new(aid, rng, results);
    aid_stream.idle();
    foreach (if_word[b]) if_word[b] = 0;
    reset_models();
    foreach (dumps_matched[c]) dumps_matched[c] = 0;
    dumps_total = 0;
    updates_seen = 0;
    mismatch_prints = 0;
    compare_values = 1;
    check_stale = 1;
    expect_updates = 0;
    update_latency_max = 0;
    answer_wait_max = 0;
    expected_stale = 0;
    cmds_seen = 0;
    strobes_on = 0;
    strobe_shift = 0;
    raw_count = 0;
    model_count = 0;
    index_offset = 0;
    held_valid = 0;
    swap_chan = -1;
    candidate_chan = -1;
    acq_record = 0;
    rst_n = 0;
    host.idle();
    memory.run();
    fork
      strobe_loop();
      aid_stream.run();
    join_none
    $display("running %s", test);
    run_loop_test(test, handled);
    if (!handled) run_review_test(test, handled);
    if (!handled) run_acq_test(test, handled);
    if (!handled) run_notch_test(test, handled);
    if (!handled) run_adaptive_test(test, handled);
    if (!handled) run_aid_test(test, handled);
    if (!handled) run_cn0_test(test, handled);
    if (!handled) run_false_lock_test(test, handled);
    if (!handled) run_test(test);
    drain_and_finish();
  end
endmodule
