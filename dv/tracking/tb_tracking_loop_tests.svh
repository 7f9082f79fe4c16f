// Loop engine tests of tb_tracking with the lock and gain units, included in the module

  // Pilots in host operation whose secondary offset the host never gives. The lock unit's
  // slips reach the bank through the NCO updates, and its declaration shows in LOCK_STATE,
  // LOCK_EVENTS[5] and the sync view, with no CmdSecCorrect at all.
  task automatic test_host_sec_sync();
    int chans[4] = '{0, 1, 2, 3};
    signal_kind_e kinds[4] = '{SignalL5, SignalL5, SignalE1, SignalE1};
    int offsets[4] = '{13, 4, 17, 7};
    int epochs[$] = '{1000, 1000, 250, 250};
    adaptive_init();
    foreach (chans[c]) host_start(c, kinds[c], 40.0, 1, 1, offsets[c]);
    adaptive_run_to(epochs);
    foreach (chans[c]) begin
      real cn0;
      bit valid;
      logic [31:0] state, events, status;
      bit aligned = sec_aligned(c, 1);
      read_lock_state(c, cn0, valid, state);
      reg_read(lock_addr(c, LockEventsOffset), events);
      reg_read(chan_addr(c, LockStatusOffset), status);
      @(negedge clk);
      sync_chan = chan_t'(c);
      @(negedge clk);
      #20ps;
      $display("host_sec_sync: channel %0d (%s, offset %0d): secondary sync %0d declared at epoch %0d, bank index aligned %0d, %0d slips, %0d clears, LOCK_EVENTS 0x%03x, view sec_sync %0d, lock status word 0x%08x",
               c, (kinds[c] == SignalL5) ? "L5 pilot" : "E1-C", offsets[c], state[19],
               sec_declare_epoch[c], aligned, slips_seen[c], sync_clears[c], events[8:0],
               sync_view.sec_sync, status);
      check(state[19], $sformatf("channel %0d: LOCK_STATE declares secondary sync", c));
      check(events[5], $sformatf("channel %0d: LOCK_EVENTS[5] set", c));
      check(aligned, $sformatf("channel %0d: the bank's secondary index follows the code", c));
      check(slips_seen[c] == offsets[c] && sync_clears[c] == 0,
            $sformatf("channel %0d: one slip for each chip of the offset, no clear", c));
      check(sync_view.sec_sync, $sformatf("channel %0d: the sync view shows the declaration", c));
      check(status[4], $sformatf("channel %0d: the loop sees the pilot synchronized", c));
      check(status[7] && status_t(status) == 1,
            $sformatf("channel %0d: the pilot still runs the host's set of one epoch", c));
    end
    adaptive_report();
  endtask

  task automatic run_loop_test(string name, output bit known);
    known = 1;
    case (name)
      "host_sec_sync": fork test_host_sec_sync(); join
      default: known = 0;
    endcase
  endtask
