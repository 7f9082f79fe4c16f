// Plant self-check against per-sample sums and noise statistics
module tb_plant;

  import lgn_pkg::*;
  import trk_plant_pkg::*;

  int checks = 0;
  int errors = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("plant check failed: %s", what);
    end
  endtask

  // Reference sum, one sample at a time
  function automatic void direct_sum(trk_channel_plant plant, longint first, longint count,
                                     output real sum_i, output real sum_q);
    sum_i = 0.0;
    sum_q = 0.0;
    for (longint n = first; n < first + count; n++) begin
      real e = plant.phase_error(n);
      sum_i += $cos(2.0 * Pi * e);
      sum_q += $sin(2.0 * Pi * e);
    end
  endfunction

  function automatic chan_cmd_t start_cmd(longint index, real freq_hz);
    chan_cmd_t cmd = '0;
    cmd.op = CmdStart;
    cmd.gen = 4'd1;
    cmd.start_index = sample_index_t'(index);
    cmd.carr_freq = CarrFreqW'(longint'(freq_hz / SampleRate * Two48));
    cmd.code_freq = CodeFreqW'(longint'(1.023e6 / SampleRate * Two48));
    return cmd;
  endfunction

  initial begin
    trk_channel_plant plant;
    epoch_dump_t dump;
    real ref_i, ref_q, got_i, got_q, mag_ref, mag_got;
    real sum_sq, mean_power;
    nco_update_t update;
    real phase_before, phase_after;
    int epochs;
    int pilot_taps;

    epochs = 2000;
    void'($value$plusargs("EPOCHS=%d", epochs));

    // Locked carrier, no noise
    plant = new(0, 64'd11);
    plant.set_kind(SignalGpsCa);
    plant.amplitude = 20.0;
    plant.traj = new(0.0, 0.0, 0.0, 0.0);
    plant.start(start_cmd(1000, 0.0), 0, 0);
    dump = plant.make_dump();
    check(dump.partial == 1'b1, "first dump is partial");
    dump = plant.make_dump();
    check(dump.partial == 1'b0 && dump.epoch == 0, "epoch 0 follows");
    check(dump.acc[TapDataP].i == 20 * 48000, "locked prompt I");
    check(dump.acc[TapDataP].q == 0, "locked prompt Q");
    check(dump.acc[TapDataHalf].i == 20 * ((48000 * 511) / 1023), "locked half prompt");
    check(dump.acc[TapDataE].i == 20 * 48000 / 2, "early tap at half a chip");
    check(dump.acc[TapPilotP].i == 0, "pilot off");
    check(dump.index == 1000 + 8 + 48000 - 1, "epoch end index");

    // Frequency and rate offset against the per-sample sum
    plant = new(1, 64'd12);
    plant.set_kind(SignalGpsCa);
    plant.fixed_bits = 1;
    plant.amplitude = 1.0;
    plant.traj = new(0.1, 180.0, 515.0, 98.0 / L1Wavelength);
    plant.start(start_cmd(0, 0.0), 0, 0);
    void'(plant.make_dump());
    for (int k = 0; k < 3; k++) begin
      longint first;
      first = plant.next_first;
      dump = plant.make_dump();
      direct_sum(plant, first, 48000, ref_i, ref_q);
      got_i = real'(dump.acc[TapDataP].i);
      got_q = real'(dump.acc[TapDataP].q);
      check((got_i - ref_i) ** 2 + (got_q - ref_q) ** 2 < (0.002 * 48000) ** 2,
            $sformatf("dynamic prompt epoch %0d (%f,%f) against (%f,%f)", k, got_i, got_q, ref_i,
                      ref_q));
    end

    // An update keeps the NCO phase continuous and changes its frequency
    plant = new(2, 64'd13);
    plant.set_kind(SignalGpsCa);
    plant.start(start_cmd(0, 100.0), 0, 0);
    void'(plant.make_dump());
    update = '0;
    update.chan = 2;
    update.gen = 4'd1;
    update.apply_index = 64'd20000;
    update.carr_freq = CarrFreqW'(longint'(250.0 / SampleRate * Two48));
    update.code_freq = CodeFreqW'(longint'(1.023e6 / SampleRate * Two48));
    plant.take_update(update);
    void'(plant.make_dump());
    phase_before = plant.nco_phase(20000);
    phase_after = 100.0 / SampleRate * 20000.0;
    check((phase_before - phase_after) ** 2 < 1.0e-12, "phase at the apply sample uses the old frequency");
    phase_after = plant.nco_phase(20001) - plant.nco_phase(20000);
    check((phase_after - 250.0 / SampleRate) ** 2 < 1.0e-20, "step after the apply sample uses the new frequency");
    check(plant.applied_updates == 1, "update applied once");

    // Stale generation is dropped
    update.gen = 4'd2;
    plant.take_update(update);
    check(plant.stale_updates == 1 && !plant.pending_valid, "stale update dropped");

    // Noise scale from C/N0
    plant = new(3, 64'd14);
    plant.set_kind(SignalGpsCa);
    plant.fixed_bits = 1;
    plant.set_cn0(40.0, 1);
    plant.traj = new(0.0, 0.0, 0.0, 0.0);
    plant.start(start_cmd(0, 0.0), 0, 0);
    void'(plant.make_dump());
    sum_sq = 0.0;
    mean_power = 0.0;
    pilot_taps = 0;
    for (int k = 0; k < epochs; k++) begin
      dump = plant.make_dump();
      sum_sq += real'(dump.acc[TapDataP].q) ** 2;
      mean_power += real'(dump.acc[TapDataP].i) / real'(epochs);
      for (int t = TapPilotVe; t <= TapPilotVl; t++)
        if (dump.acc[t].i != 0 || dump.acc[t].q != 0) pilot_taps++;
      if (dump.acc[TapPilotHalf].i != 0 || dump.acc[TapPilotHalf].q != 0) pilot_taps++;
    end
    check(pilot_taps == 0, $sformatf("%0d pilot taps with noise while the pilot is off", pilot_taps));
    sum_sq /= real'(epochs);
    mag_ref = 21.0 * 21.0 * 48000.0;
    check(sum_sq > 0.93 * mag_ref && sum_sq < 1.07 * mag_ref,
          $sformatf("noise variance %f against %f", sum_sq, mag_ref));
    mag_got = 10.0 * $log10(mean_power * mean_power / (2.0 * mag_ref) / 1.0e-3);
    check(mag_got > 39.7 && mag_got < 40.3, $sformatf("C/N0 from the prompt %f dB-Hz", mag_got));

    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
