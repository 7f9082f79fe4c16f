// Gain unit iteration limit in normal adaptive operation, included in tb_tracking

  // All 64 channels on Kalman gains over GPS C/A, E1 and L5 at 25 to 50 dB-Hz. Each channel
  // steps its C/N0 by 4 dB once it has had time to reach the adaptive state and steps back
  // later, so that the meter, T and the repeated solves move while the loops run. No solve may
  // stop at its iteration limit.
  task automatic test_gain_limit_normal();
    real base_cn0[NumChannels];
    int epoch_ms[NumChannels];
    int phase_ms[3] = '{2000, 1500, 1500};
    int epochs[$];
    string flagged_channels = "";
    string status_channels = "";
    int repeat_total = 0;
    int repeat_channels = 0;
    int t_changes_total = 0;
    logic [31:0] word;

    adaptive_init();
    watchdog_cycles = 60_000_000;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    for (int c = 0; c < NumChannels; c++) begin
      base_cn0[c] = 25.0 + 25.0 * real'(c) / real'(NumChannels - 1);
      case (c % 3)
        0: begin
          adaptive_start(c, SignalGpsCa, base_cn0[c], 1, 2.0, 0, 20, 0, 0, 1);
          plant[c].bit_offset = (7 * c) % 20;
        end
        1: adaptive_start(c, SignalE1, base_cn0[c], 1, 2.0, 1, 1, c % 25, 0, 1);
        default: begin
          if (c % 2 == 0) adaptive_start(c, SignalL5, base_cn0[c], 1, 2.0, 1, 1, c % 20, 0, 1);
          else begin
            adaptive_start(c, SignalL5, base_cn0[c], 1, 2.0, 0, 10, 0, 0, 1, c % 10);
            plant[c].bit_offset = c % 10;
          end
        end
      endcase
      epoch_ms[c] = (c % 3 == 1) ? 4 : 1;
    end

    // Weak channels step up and strong ones down, so every level stays within 25 to 50 dB-Hz
    foreach (phase_ms[p]) begin
      if (p > 0)
        for (int c = 0; c < NumChannels; c++)
          plant[c].set_cn0(base_cn0[c] + ((p == 1) ? ((base_cn0[c] < 37.5) ? 4.0 : -4.0) : 0.0), 1);
      epochs.delete();
      for (int c = 0; c < NumChannels; c++) epochs.push_back(phase_ms[p] / epoch_ms[c]);
      adaptive_run_to(epochs);
    end

    // Per channel: the sticky flag, the lock status word's limit bit and the solves seen
    for (int c = 0; c < NumChannels; c++) begin
      logic [31:0] flags, iter;
      int epochs_flagged = 0;
      int t_changes = 0;
      foreach (status_trace[c][k]) begin
        if (status_trace[c][k][19]) epochs_flagged++;
        if (k > 0 && status_mode(status_trace[c][k]) == 3 && status_mode(status_trace[c][k - 1]) == 3 &&
            status_t(status_trace[c][k]) != status_t(status_trace[c][k - 1]))
          t_changes++;
      end
      reg_read(gain_chan_addr(c, gain_model_pkg::ChanFlagsOffset), flags);
      reg_read(gain_chan_addr(c, gain_model_pkg::ChanIterOffset), iter);
      if (flags[0]) flagged_channels = $sformatf("%s %0d", flagged_channels, c);
      if (epochs_flagged > 0) status_channels = $sformatf("%s %0d", status_channels, c);
      if (visited(c, lgn_track_pkg::ChanModeAdaptive) && repeat_sets[c] >= 2) repeat_channels++;
      repeat_total += repeat_sets[c];
      t_changes_total += t_changes;
      $display("gain_limit_normal: channel %2d %-11s %4.1f dB-Hz: %s; T %0d, %0d changes of T in adaptive, %0d Kalman sets, %0d after the first, last %0d iterations, %0d limit results, GAIN_CHAN_FLAGS 0x%0x, %0d epochs with the limit bit",
               c, plant[c].kind.name(), base_cn0[c], sequence_text(c), status_t(status_trace[c][$]), t_changes,
               kalman_sets[c], repeat_sets[c], iter[9:0], limit_sets[c], flags[1:0], epochs_flagged);
    end
    reg_read(gain_model_pkg::LimitCountAddr, word);
    $display("gain_limit_normal: %0d repeated Kalman sets, %0d adaptive channels with two or more, %0d changes of T in adaptive",
             repeat_total, repeat_channels, t_changes_total);
    $display("gain_limit_normal: GAIN_LIMIT_COUNT %0d, %0d gain_limit_o pulses, %0d sets that the model stops at the limit",
             word[15:0], gain_limit_pulses, model_limit_sets);
    check(word[15:0] == 0, $sformatf("GAIN_LIMIT_COUNT reads %0d", word[15:0]));
    check(gain_limit_pulses == 0, $sformatf("gain_limit_o pulsed %0d times", gain_limit_pulses));
    check(flagged_channels == "", {"GAIN_CHAN_FLAGS iteration limit set on channels", flagged_channels});
    check(status_channels == "", {"limit bit of the lock status word seen on channels", status_channels});

    // The run must have done what it is for
    check(repeat_channels >= 16, $sformatf("only %0d adaptive channels with two or more repeated Kalman sets",
                                         repeat_channels));
    check(t_changes_total > 0, "no change of T in the adaptive state");
    adaptive_report();
  endtask
