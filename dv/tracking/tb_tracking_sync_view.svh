// Sync view checks of tb_tracking, included in the module

  localparam int SmallChannels = 8;
  localparam int WrapSettle = 150;
  localparam int ReportLimit = 10;
  localparam logic [RegAddrW-1:0] FalseLockAddr = RegionLock + 20'h14;
  localparam logic [31:0] FalseLockDefault = 32'h0005_1000;

  // Second tracking with fewer channels, so that a channel number past the build's count can be
  // asked. Its clock runs only in the sync view test, to keep the other tests as fast as before.
  logic small_clk_on = 1'b0;
  logic small_rst_n = 1'b0;
  wire small_clk = clk & small_clk_on;
  logic small_cmd_valid = 1'b0;
  chan_cmd_t small_cmd = '0;
  reg_req_t small_reg_req = '0;
  reg_rsp_t small_reg_rsp;
  chan_t small_sync_chan = '0;
  sync_view_t small_sync_view;
  logic small_dump_ready;
  logic small_update_valid;
  nco_update_t small_update;
  logic [SmallChannels-1:0][LockStatusW-1:0] small_lock_status;
  logic small_stale_dump;
  logic small_mode_change;
  logic small_gain_limit;
  logic small_lock_event;

  lgn_tracking #(
      .NumChannels(SmallChannels)
  ) small_dut (
      .clk_i           (small_clk),
      .rst_ni          (small_rst_n),
      .dump_valid_i    (1'b0),
      .dump_i          ('0),
      .dump_ready_o    (small_dump_ready),
      .cmd_valid_i     (small_cmd_valid),
      .cmd_i           (small_cmd),
      .aid_jerk_valid_i(1'b0),
      .aid_jerk_i      ('0),
      .update_valid_o  (small_update_valid),
      .update_o        (small_update),
      .lock_status_o   (small_lock_status),
      .sync_chan_i     (small_sync_chan),
      .sync_view_o     (small_sync_view),
      .reg_req_i       (small_reg_req),
      .reg_rsp_o       (small_reg_rsp),
      .stale_dump_o    (small_stale_dump),
      .mode_change_o   (small_mode_change),
      .gain_limit_o    (small_gain_limit),
      .lock_event_o    (small_lock_event)
  );

  // Per-channel state behind the expected view
  logic [31:0] view_cfg[NumChannels];
  int view_offset[NumChannels];
  int view_old_offset[NumChannels];
  longint view_offset_cycle[NumChannels];
  int view_field[NumChannels];
  int view_wraps[NumChannels];
  int view_lock_phase[NumChannels];
  sync_view_t view_last[NumChannels];
  bit view_have_last[NumChannels];
  bit view_stopped[NumChannels];
  logic [31:0] view_status_prev[NumChannels];

  // Questions and answers
  int view_chans[$];
  bit view_on = 0;
  int view_answers = 0;
  int view_edge_answers = 0;
  int view_phase_skips = 0;
  int view_mismatches = 0;
  int view_unstable = 0;
  int view_edge_checks = 0;
  int view_edge_errors = 0;
  int view_tracking[NumChannels];
  int view_both_flags[NumChannels];
  int view_fallback[NumChannels];
  int view_bank_ahead[NumChannels];
  int view_after_wrap[NumChannels];
  int view_slips[NumChannels];
  longint view_first_slip[NumChannels];

  // Steps of the sec_sync answers, judged at the end against LOCK_STATE
  typedef struct {
    longint at;
    bit value;
  } view_step_t;
  view_step_t sec_steps[NumChannels][$];

  // LOCK_STATE reads with the cycles that bound them
  typedef struct {
    longint first;
    longint last;
    logic [31:0] word;
  } lock_read_t;
  lock_read_t lock_reads[NumChannels][$];
  int poll_chans[$];
  bit poll_on = 0;
  bit poll_busy = 0;

  function automatic int view_period(logic [31:0] track_cfg);
    return (track_cfg[20:16] == 5'd0) ? 1 : int'(track_cfg[20:16]);
  endfunction

  function automatic int view_mod(int value, int period);
    return ((value % period) + period) % period;
  endfunction

  // Expected view from TRACK_CFG, the lock status word, the lock unit's bit phase and the wrap
  // offset. The sec_sync is the lock unit's declaration in both operations and is judged apart.
  function automatic sync_view_t view_expect(logic [31:0] track_cfg, logic [31:0] status,
                                             int lock_phase, int offset);
    sync_view_t v = '0;
    int period = view_period(track_cfg);
    int phase;
    bit adaptive = track_cfg[12];
    if (adaptive) phase = status[3] ? lock_phase : 0;
    else phase = int'(track_cfg[28:24]);
    v.tracking = status[1] & ~status[2];
    v.sec_sync = 0;
    v.bit_sync = adaptive ? status[3] : track_cfg[8];
    v.bit_period = BitPhaseW'(period);
    v.bit_phase = BitPhaseW'(view_mod(phase - offset, period));
    return v;
  endfunction

  function automatic bit view_match(sync_view_t got, sync_view_t want, bit adaptive, bit phase_known);
    if (got.tracking !== want.tracking || got.bit_sync !== want.bit_sync
        || got.bit_period !== want.bit_period)
      return 0;
    if ($isunknown(got.sec_sync)) return 0;
    if (phase_known && got.bit_phase !== want.bit_phase) return 0;
    return 1;
  endfunction

  function automatic string view_text(sync_view_t v);
    return $sformatf("{tracking %0d, sec_sync %0d, bit_sync %0d, period %0d, phase %0d}",
                     v.tracking, v.sec_sync, v.bit_sync, v.bit_period, v.bit_phase);
  endfunction

  function automatic void view_note(bit ok, string what);
    if (ok) return;
    view_mismatches++;
    if (view_mismatches <= ReportLimit) $error("%s", what);
  endfunction

  // Writes TRACK_CFG and keeps it for the expected view
  task automatic view_track_cfg(int c, logic [31:0] word);
    reg_write(chan_addr(c, TrackCfgOffset), word);
    view_cfg[c] = word;
  endtask

  // Judges the answer to a question of the previous cycle. The lock status word may change in
  // the cycle of the question, so an answer that matches the word of the cycle before or after
  // is taken as an edge and counted apart.
  function automatic void view_judge(int c, longint asked, sync_view_t got, logic [31:0] prior,
                                     logic [31:0] during, logic [31:0] after);
    logic [31:0] words[3] = '{during, prior, after};
    int offsets[$];
    bit adaptive = view_cfg[c][12];
    bit phase_known = !(adaptive && ((during[3] && view_lock_phase[c] < 0) || view_stopped[c]));
    bit matched = 0;
    bit primary;
    sync_view_t want = view_expect(view_cfg[c], during, view_lock_phase[c], view_offset[c]);

    offsets.push_back(view_offset[c]);
    if (cycle - view_offset_cycle[c] < WrapSettle) offsets.push_back(view_old_offset[c]);
    primary = view_match(got, want, adaptive, phase_known);
    if (!phase_known && !view_stopped[c]) view_phase_skips++;
    foreach (words[w])
      foreach (offsets[o])
        if (!matched && view_match(got, view_expect(view_cfg[c], words[w], view_lock_phase[c],
                                                    offsets[o]), adaptive, phase_known))
          matched = 1;
    view_answers++;
    if (matched && !primary) view_edge_answers++;
    view_note(matched, $sformatf("cycle %0d: view of channel %0d is %s, expected %s (lock status 0x%08x, TRACK_CFG 0x%08x, offset %0d)",
                                 asked, c, view_text(got), view_text(want), during, view_cfg[c],
                                 view_offset[c]));

    if (got.tracking) view_tracking[c]++;
    if (during[1] && during[2]) view_both_flags[c]++;
    if (during[18:16] == 3'(lgn_track_pkg::ChanModeFallback)) view_fallback[c]++;
    if (adaptive && during[4] && !got.sec_sync) view_bank_ahead[c]++;
    if (view_wraps[c] > 0 && got.bit_sync && cycle - view_offset_cycle[c] >= WrapSettle)
      view_after_wrap[c]++;
    if (sec_steps[c].size() == 0 || sec_steps[c][$].value != got.sec_sync)
      sec_steps[c].push_back('{at: asked, value: got.sec_sync});
    view_last[c] = got;
    view_have_last[c] = 1;
  endfunction

  // Commands, dumps and updates as they pass, for the wrap offset and the slips
  function automatic void view_watch_ports();
    // A stop keeps the loop engine's row, so only a start clears the offset. The phase of a
    // stopped adaptive channel is not judged, because the lock unit clears its own at the stop.
    if (cmd_valid && cmd.op == CmdStop) view_stopped[int'(cmd.chan)] = 1;
    if (cmd_valid && cmd.op == CmdStart) begin
      int c = int'(cmd.chan);
      view_stopped[c] = 0;
      view_old_offset[c] = view_offset[c];
      view_offset[c] = 0;
      view_offset_cycle[c] = cycle;
      view_field[c] = 0;
      view_wraps[c] = 0;
      view_lock_phase[c] = -1;
    end
    if (dump_valid && dump_ready && !dump.partial) begin
      int c = int'(dump.chan);
      int field = int'(dump.epoch);
      int period = view_period(view_cfg[c]);
      if (field < view_field[c]) begin
        view_old_offset[c] = view_offset[c];
        view_offset[c] = view_offset[c] + 65536 % period;
        view_offset_cycle[c] = cycle;
        view_wraps[c]++;
      end
      view_field[c] = field;
      // An epoch starts a bit when (e - bit_phase) mod Pb is zero. Fields 0 and 1 may belong to
      // a wrap that the view does not hold yet, so they are not judged.
      if (view_have_last[c] && view_last[c].bit_sync && period > 1 && field > 1
          && cycle - view_offset_cycle[c] >= WrapSettle) begin
        bit starts = (view_mod(field - int'(view_last[c].bit_phase), period) == 0);
        view_edge_checks++;
        if (starts != plant[c].is_bit_edge(plant[c].next_epoch - 1)) begin
          view_edge_errors++;
          view_note(0, $sformatf("channel %0d epoch field %0d: view phase %0d says bit start %0d, the plant %0d",
                                 c, field, view_last[c].bit_phase, starts, !starts));
        end
      end
    end
    if (update_valid && update.pilot_corr.valid && int'(update.gen) == int'(generation[int'(update.chan)])
        && update.pilot_corr.amount != '0) begin
      int c = int'(update.chan);
      if (view_slips[c] == 0) view_first_slip[c] = cycle;
      view_slips[c]++;
    end
  endfunction

  // Asks one channel per cycle in turn. The answer must not move inside the cycle in which the
  // next question is put, because the view is registered.
  initial begin : view_monitor
    int turn;
    int asked;
    longint asked_cycle;
    logic [31:0] asked_before;
    logic [31:0] asked_during;
    sync_view_t answer;
    turn = 0;
    asked = -1;
    forever begin
      @(negedge clk);
      if (!view_on) begin
        asked = -1;
        continue;
      end
      #20ps;
      view_watch_ports();
      answer = sync_view;
      if (asked >= 0)
        view_judge(asked, asked_cycle, answer, asked_before, asked_during, lock_status[asked]);
      asked = view_chans[turn];
      turn = (turn + 1) % view_chans.size();
      sync_chan = chan_t'(asked);
      asked_cycle = cycle;
      asked_before = view_status_prev[asked];
      asked_during = lock_status[asked];
      foreach (view_chans[k]) view_status_prev[view_chans[k]] = lock_status[view_chans[k]];
      #10ps;
      if (sync_view !== answer) begin
        view_unstable++;
        view_note(0, $sformatf("cycle %0d: view moved with sync_chan_i inside the cycle", cycle));
      end
    end
  end

  // Reads LOCK_STATE of the adaptive channels in turn while the test lets it use the bus
  initial begin : lock_poller
    int turn;
    turn = 0;
    forever begin
      @(negedge clk);
      if (!poll_on || poll_chans.size() == 0) continue;
      begin
        int c;
        longint first;
        logic [31:0] word;
        bit error;
        c = poll_chans[turn];
        first = cycle;
        turn = (turn + 1) % poll_chans.size();
        poll_busy = 1;
        reg_access(1'b0, lock_addr(c, LockStateOffset), '0, word, error);
        poll_busy = 0;
        check(!error, $sformatf("LOCK_STATE of channel %0d answered SLVERR", c));
        lock_reads[c].push_back('{first: first, last: cycle, word: word});
        if (word[18]) view_lock_phase[c] = int'(word[28:24]);
      end
    end
  end

  // Holds the poller off the bus for the test's own accesses
  task automatic poll_pause();
    poll_on = 0;
    while (poll_busy) @(negedge clk);
  endtask

  // Value of the sec_sync answers at a cycle, -1 before the first answer
  function automatic int sec_at(int c, longint at);
    int value = -1;
    for (int k = 0; k < sec_steps[c].size(); k++) if (sec_steps[c][k].at <= at) value = sec_steps[c][k].value;
    return value;
  endfunction

  // Every LOCK_STATE read must find the same sec_sync in an answer of the cycles it spans, give
  // or take the rotation of questions
  task automatic judge_sec_sync(int c, output int agreed, output int rises, output int falls);
    int slack = view_chans.size() + 2;
    agreed = 0;
    rises = 0;
    falls = 0;
    for (int k = 0; k < sec_steps[c].size(); k++) begin
      if (k > 0 && sec_steps[c][k].value) rises++;
      if (k > 0 && !sec_steps[c][k].value) falls++;
    end
    for (int r = 0; r < lock_reads[c].size(); r++) begin
      lock_read_t read = lock_reads[c][r];
      bit found = (sec_at(c, read.first - slack) == int'(read.word[19]));
      for (int k = 0; k < sec_steps[c].size(); k++)
        if (sec_steps[c][k].at > read.first - slack && sec_steps[c][k].at <= read.last + slack
            && sec_steps[c][k].value == read.word[19])
          found = 1;
      if (found) agreed++;
      else
        view_note(0, $sformatf("channel %0d: LOCK_STATE 0x%08x read in cycles %0d to %0d, no sec_sync answer of %0d there",
                               c, read.word, read.first, read.last, read.word[19]));
    end
  endtask

  function automatic longint first_read_with(int c, int bit_index, longint after);
    for (int r = 0; r < lock_reads[c].size(); r++)
      if (lock_reads[c][r].first > after && lock_reads[c][r].word[bit_index]) return lock_reads[c][r].last;
    return -1;
  endfunction

  // Small build: a started channel in host operation, an idle one and every number past the
  // channel count, asked in alternation so that an unregistered answer would show
  task automatic small_access(bit write, logic [RegAddrW-1:0] addr, logic [31:0] wdata);
    int waited = 0;
    @(negedge clk);
    small_reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    #10ps;
    while (!small_reg_rsp.ready) begin
      @(negedge clk);
      #10ps;
      waited++;
      if (waited > 200) $fatal(1, "small build: register access at 0x%05x never answered", addr);
    end
    check(!small_reg_rsp.error, $sformatf("small build: access to 0x%05x answered SLVERR", addr));
    @(negedge clk);
    small_reg_req <= '0;
  endtask

  task automatic small_view_checks();
    logic [31:0] cfg_words[SmallChannels];
    chan_cmd_t command = '0;
    int order[$];
    int previous = -1;
    int answers = 0;
    int zero_answers = 0;
    int wrong = 0;
    sync_view_t answer;

    small_clk_on = 1'b1;
    repeat (4) @(negedge clk);
    small_rst_n = 1'b1;
    repeat (2) @(negedge clk);
    foreach (cfg_words[c]) cfg_words[c] = '0;
    cfg_words[SmallChannels-1] = {3'd0, 5'd5, 3'd0, 5'd20, 7'd0, 1'b1, 2'd0, 2'd1, 4'd0};
    small_access(1'b1, RegionTrackChannel + RegAddrW'((SmallChannels - 1) * 256) + TrackCfgOffset,
                 cfg_words[SmallChannels-1]);
    command.op = CmdStart;
    command.chan = chan_t'(SmallChannels - 1);
    command.gen = 4'd1;
    command.start_index = sample_index_t'(5000);
    command.track = '{band: BandL1, data_on: 1'b1, pilot_on: 1'b0, data_sec_len: '0, pilot_sec_len: '0};
    @(negedge clk);
    small_cmd <= command;
    small_cmd_valid <= 1'b1;
    @(negedge clk);
    small_cmd_valid <= 1'b0;
    repeat (300) @(negedge clk);

    for (int c = 0; c < (1 << ChanW); c++) begin
      order.push_back(c);
      order.push_back(SmallChannels - 1);
    end
    order.push_back(0);
    foreach (order[k]) begin
      @(negedge clk);
      #20ps;
      answer = small_sync_view;
      if (previous >= 0) begin
        sync_view_t want = '0;
        if (previous < SmallChannels)
          want = view_expect(cfg_words[previous], small_lock_status[previous], -1, 0);
        answers++;
        if (previous >= SmallChannels) zero_answers++;
        if (answer !== want) begin
          wrong++;
          view_note(0, $sformatf("small build: view of channel %0d is %s, expected %s", previous,
                                 view_text(answer), view_text(want)));
        end
      end
      small_sync_chan = chan_t'(order[k]);
      previous = order[k];
      #10ps;
      if (small_sync_view !== answer) begin
        wrong++;
        view_note(0, "small build: view moved with sync_chan_i inside the cycle");
      end
    end
    $display("sync_view: small build of %0d channels: %0d answers, %0d for channels %0d to %0d, %0d wrong",
             SmallChannels, answers, zero_answers, SmallChannels, (1 << ChanW) - 1, wrong);
    check(wrong == 0 && zero_answers == (1 << ChanW) - SmallChannels,
          "small build: views of channels in and past the channel count");
    small_clk_on = 1'b0;
  endtask

  // Runs every listed channel in steps of 100 epochs
  task automatic view_steps(int chans[$], int steps);
    for (int k = 0; k < steps; k++) begin
      foreach (chans[i]) run_epochs(chans[i], 100);
      run_plant();
    end
  endtask

  // Moves a channel's epoch count 65,000 epochs on, so that its field wraps within a few hundred
  // dumps. Tracking sees a run of lost dumps. The jump is a multiple of the bit period and of
  // every secondary length, so the plant's bits and codes keep their phase.
  function automatic void view_jump(int c);
    plant[c].next_epoch += 65000;
  endfunction

  task automatic view_read(int c, logic [RegAddrW-1:0] offset, output logic [31:0] word);
    poll_pause();
    reg_read(lock_addr(c, offset), word);
    poll_on = 1;
  endtask

  task automatic test_sync_view();
    int pilot = 3;
    int host = 5;
    int data = 7;
    int host_pilot = 9;
    int host_pilot_unsynced = 0;
    int idle = 0;
    int host_phase;
    int data_truth;
    int agreed[NumChannels];
    int rises[NumChannels];
    int falls[NumChannels];
    longint declared;
    int data_phase;
    int data_wraps;
    longint restart_cycle;
    bit data_jumped = 0;
    logic [31:0] word;
    loop_design_t plan;
    int all[$];

    watchdog_cycles = 3000000;
    for (int c = 0; c < NumChannels; c++) begin
      view_cfg[c] = '0;
      view_offset[c] = 0;
      view_old_offset[c] = 0;
      view_offset_cycle[c] = 0;
      view_field[c] = 0;
      view_wraps[c] = 0;
      view_lock_phase[c] = -1;
      view_have_last[c] = 0;
      view_stopped[c] = 0;
      view_status_prev[c] = '0;
      view_tracking[c] = 0;
      view_both_flags[c] = 0;
      view_fallback[c] = 0;
      view_bank_ahead[c] = 0;
      view_after_wrap[c] = 0;
      view_slips[c] = 0;
      view_first_slip[c] = -1;
    end

    small_view_checks();

    // Channels: an adaptive L5 pilot two chips off, a host GPS C/A channel with bit sync and a
    // bit phase in TRACK_CFG, and an adaptive GPS C/A channel
    enable_gain_unit(32'h00EB_A3D7);
    // A lower histogram count brings the adaptive channel's bit sync within the first second
    reg_write(BitSyncAddr, 32'h0000_0810);

    free_run[pilot] = 1;
    configure(pilot, SignalL5);
    plant[pilot].set_cn0(45.0, 1);
    plant[pilot].traj = new(0.0, -900.0, 0.0, 0.0);
    view_track_cfg(pilot, {11'd0, 5'd10, 3'd0, 1'b1, 11'd0, 1'b1});

    free_run[host] = 1;
    configure(host, SignalGpsCa);
    plant[host].bit_offset = 11;
    host_phase = (20 - plant[host].bit_offset % 20) % 20;
    plant[host].set_cn0(45.0, 1);
    plant[host].traj = new(0.0, 600.0, 0.0, 0.0);
    plan = test_plans::host_design(1, plant[host].epoch_seconds(), 1, 3, 5.0, 0, 0.0, 1);
    write_track_cfg(host, 0, 1, 1, 20, host_phase);
    view_cfg[host] = {3'd0, 5'(host_phase), 3'd0, 5'd20, 7'd0, 1'b1, 2'd0, 2'd1, 4'd0};
    load_design(host, plan, next_generation(host, 1));

    free_run[data] = 1;
    configure(data, SignalGpsCa);
    plant[data].bit_offset = 7;
    data_truth = (20 - plant[data].bit_offset % 20) % 20;
    plant[data].set_cn0(45.0, 1);
    plant[data].traj = new(0.0, 1500.0, 0.0, 0.0);
    view_track_cfg(data, {11'd0, 5'd20, 3'd0, 1'b1, 12'd0});

    free_run[host_pilot] = 1;
    configure(host_pilot, SignalL5);
    plant[host_pilot].set_cn0(45.0, 1);
    plant[host_pilot].traj = new(0.0, 300.0, 0.0, 0.0);
    plan = test_plans::host_design(1, plant[host_pilot].epoch_seconds(), 1, 3, 5.0, 0, 0.0, 1);
    view_track_cfg(host_pilot, {11'd0, 5'd10, 10'd0, 2'd1, 3'd0, 1'b1});
    load_design(host_pilot, plan, next_generation(host_pilot, 1));

    view_chans = '{pilot, host, data, host_pilot, idle};
    poll_chans = '{pilot, host, data, host_pilot};
    all = '{pilot, host, data, host_pilot};
    view_on = 1;
    poll_on = 1;
    repeat (10) @(negedge clk);
    poll_pause();
    start_channel(pilot, 10000, 2.0, 0, 2);
    start_channel(host, 10500, 0.5, 0, 0);
    start_channel(data, 11000, 3.0, 0, 0);
    start_channel(host_pilot, 11500, 0.5, 0, 0);
    poll_on = 1;

    // Pull-in, phase lock, the pilot's search and the host channel's wrap
    view_steps(all, 4);
    view_jump(host);
    view_steps(all, 8);
    if (view_lock_phase[data] >= 0) begin
      view_jump(data);
      data_jumped = 1;
    end
    view_steps(all, 4);

    // False lock with a zero threshold, then the default again
    poll_pause();
    reg_write(FalseLockAddr, 32'h0005_0000);
    poll_on = 1;
    view_steps(all, 6);
    poll_pause();
    reg_write(FalseLockAddr, FalseLockDefault);
    poll_on = 1;
    view_steps(all, 2);

    // A restart of the pilot and a stop of the adaptive C/A channel
    poll_pause();
    restart_cycle = cycle;
    start_channel(pilot, plant[pilot].next_first + 5000, 2.0, 0, 2);
    data_phase = view_lock_phase[data];
    data_wraps = view_wraps[data];
    stop_channel(data);
    target_epochs[data] = sent_epochs[data];
    poll_on = 1;
    view_steps('{pilot, host, host_pilot}, 2);
    repeat (200) @(negedge clk);
    view_read(pilot, LockEventsOffset, word);
    poll_pause();
    view_on = 0;

    // Verdicts
    foreach (all[i]) judge_sec_sync(all[i], agreed[all[i]], rises[all[i]], falls[all[i]]);
    for (int r = 0; r < lock_reads[host_pilot].size(); r++)
      if (lock_reads[host_pilot][r].word[31] && !lock_reads[host_pilot][r].word[19]) host_pilot_unsynced++;
    declared = first_read_with(pilot, 19, 0);
    $display("sync_view: %0d answers judged, %0d at a lock status edge or wrap, %0d with the lock unit's bit phase not yet read, %0d mismatches",
             view_answers, view_edge_answers, view_phase_skips, view_mismatches);
    $display("sync_view: pilot: tracking in %0d answers, %0d slips (first at cycle %0d), declared by cycle %0d, %0d answers with the bank's flag ahead of sec_sync, LOCK_STATE reads agreeing %0d of %0d, rises %0d, falls %0d, LOCK_EVENTS 0x%03x",
             view_tracking[pilot], view_slips[pilot], view_first_slip[pilot], declared,
             view_bank_ahead[pilot], agreed[pilot], lock_reads[pilot].size(), rises[pilot],
             falls[pilot], word[8:0]);
    $display("sync_view: host: tracking in %0d answers, %0d wraps, %0d answers after the wrap, bit phase %0d, view phase now %0d",
             view_tracking[host], view_wraps[host], view_after_wrap[host], host_phase,
             view_last[host].bit_phase);
    $display("sync_view: adaptive C/A: tracking in %0d answers, lock unit's bit phase %0d (truth %0d), %0d wraps (jumped %0d), phase lock and false lock together in %0d answers, fallback in %0d, LOCK_STATE reads agreeing %0d of %0d",
             view_tracking[data], data_phase, data_truth, data_wraps, data_jumped,
             view_both_flags[data], view_fallback[data], agreed[data], lock_reads[data].size());
    $display("sync_view: host pilot: tracking in %0d answers, %0d LOCK_STATE reads of the running channel without secondary sync, LOCK_STATE reads agreeing %0d of %0d, rises %0d, falls %0d",
             view_tracking[host_pilot], host_pilot_unsynced, agreed[host_pilot],
             lock_reads[host_pilot].size(), rises[host_pilot], falls[host_pilot]);
    $display("sync_view: host: LOCK_STATE reads agreeing %0d of %0d, rises %0d",
             agreed[host], lock_reads[host].size(), rises[host]);
    $display("sync_view: %0d bit starts judged against the plant, %0d wrong, %0d answers moved inside their cycle",
             view_edge_checks, view_edge_errors, view_unstable);

    check(view_answers > 10000 && view_mismatches == 0,
          $sformatf("%0d view mismatches in %0d answers", view_mismatches, view_answers));
    check(view_unstable == 0, "the view is registered");
    check(view_tracking[pilot] > 0 && view_tracking[host] > 0 && view_tracking[data] > 0
          && view_tracking[host_pilot] > 0,
          "every running channel reaches phase lock in the view");
    check(view_slips[pilot] > 0 && declared > 0 && view_first_slip[pilot] < declared,
          "the pilot's first window slips before the declaration");
    check(view_bank_ahead[pilot] > 0, "the bank's sync flag is set before sec_sync");
    foreach (all[i])
      check(lock_reads[all[i]].size() > 0 && agreed[all[i]] == lock_reads[all[i]].size(),
            $sformatf("sec_sync of channel %0d agrees with every LOCK_STATE read", all[i]));
    check(rises[pilot] == 1 && falls[pilot] == 1 && sec_at(pilot, restart_cycle + 8) == 0,
          "sec_sync rises once at the declaration and falls at the restart");
    check(word[5], "LOCK_EVENTS records the secondary sync");
    check(host_pilot_unsynced > 0 && rises[host_pilot] == 1 && falls[host_pilot] == 0,
          "a host pilot's sec_sync rises once, with the lock unit's declaration");
    check(rises[host] == 0 && sec_at(host, cycle) == 0,
          "no sec_sync on a host channel without a secondary code");
    check(view_wraps[host] == 1 && view_after_wrap[host] > 0
          && int'(view_last[host].bit_phase) == view_mod(host_phase - 65536 % 20, 20),
          "host channel's bit phase follows the wrap");
    check(data_phase == data_truth, "the lock unit's bit phase matches the plant");
    check(data_jumped && data_wraps == 1, "the adaptive channel's field wraps after its bit sync");
    check(view_edge_checks > 1000 && view_edge_errors == 0, "view phases give the plant's bit starts");
    // Under the zero threshold every false lock is also strong, which ends and blocks the
    // claims of the host channels. An adaptive channel makes a false-lock step instead,
    // which leaves both flags clear.
    check(view_both_flags[pilot] + view_both_flags[host] == 0, "host channels never show phase lock and false lock together");
    check(view_both_flags[data] == 0, "the adaptive C/A channel steps rather than showing false lock");
  endtask
