// Tests of the compact build, included in tb_compact_build

localparam int CodeChips = 63;
localparam int MeasPeriod = 48000;

function automatic real magnitude(real x);
  return (x < 0.0) ? -x : x;
endfunction

function automatic real epoch_samples(int unsigned chips);
  return real'(chips) * LgnSampleRate / lgn_band_info::chip_hz[0];
endfunction

// Register access: reads, read-back, answer timing and every kind of refused access
task automatic test_apb();
  logic [31:0] value;
  bit error;
  bring_up();
  host.read_expect(20'h000, 32'h4C47_4E53);
  host.read_expect(20'h004, 32'h0001_0000);
  host.read_expect(20'h008, 32'h0000_0118, 32'hFFF7_FFFF);
  results.check(host.last_wait == 2, $sformatf(
                "global read answered %0d cycles after setup, expected 2", host.last_wait));
  host.read_expect(RegionInputCond + 20'h008, 16);
  results.check(host.last_wait == 3, $sformatf(
                "input conditioning read answered %0d cycles after setup, expected 3",
                host.last_wait));
  host.read_expect(20'h030, if_word[31:0]);
  host.read_expect(20'h034, {16'd0, if_word[47:32]});

  // read-back of a global, a channel and a tracking register, in back-to-back accesses
  host.max_gap = 0;
  host.write_ok(20'h014, 32'h0002_0010);
  host.read_expect(20'h014, 32'h0002_0010);
  host.write_ok(RegionChannel + 20'(23 * 'h100) + 20'h04, 32'd1023);
  host.read_expect(RegionChannel + 20'(23 * 'h100) + 20'h04, 32'd1023);
  host.write_ok(RegionChannel + 20'(23 * 'h100) + 20'h74, 32'h1234_5678);
  host.read_expect(RegionChannel + 20'(23 * 'h100) + 20'h74, 32'h1234_5678);
  host.max_gap = 2;

  // refused: partial strobes, read-only, unmapped, and the parts the build lacks
  host.write_err(20'h014, 32'h0000_0001, 4'b0111);
  host.write_err(20'h014, 32'h0000_0001, 4'b0000);
  host.read_expect(20'h014, 32'h0002_0010);
  host.write_err(20'h000, 32'h0);
  host.write_err(20'h008, 32'h0);
  host.read_err(20'h0FFC);
  host.read_err(20'h08000);
  host.read_err(20'hF0000);
  host.read_err(RegionInputCond + 20'h800);
  host.write_err(RegionInputCond + 20'h800, 32'h1);
  host.read_err(RegionInputCond + 20'h100);
  host.read_err(RegionInputCond + 20'h120);
  host.write_err(RegionInputCond + 20'h100, 32'h1);
  for (int unsigned a = 'h020; a <= 'h040; a += 4) host.read_err(RegionMeasDma + 20'(a));
  host.write_err(RegionMeasDma + 20'h020, 32'h1000);
  host.read_err(RegionAid);
  host.write_err(RegionAid, 32'h1);
  host.read_err(RegionChannel + 20'(24 * 'h100));
  host.write_err(RegionChannel + 20'(24 * 'h100) + 20'h04, 32'd1023);
  host.read_err(RegionChannel + 20'(63 * 'h100) + 20'hA0);
  host.read_err(RegionTrackChannel + 20'(24 * 'h100));
  host.read_err(FifoData);
  host.write_err(FifoData, 32'h0);
  host.write_err(RegionChannel + 20'(3 * 'h100) + 20'hA0, 32'h0);

  // the record FIFO registers after reset
  host.read_expect(FifoCtrl, 0);
  host.read_expect(FifoStatus, 0);
  host.read_expect(FifoDropCount, 0);
  host.write_ok(FifoCtrl, 1);
  host.read_expect(FifoCtrl, 1);
  host.write_ok(FifoCtrl, 0);

  // random addresses in and around the map: every answer within the bound, zero data on errors
  for (int k = 0; k < 300; k++) begin
    logic [19:0] addr;
    addr = 20'(rng.range(0, 'h5FFFF)) & ~20'h3;
    host.read(addr, value, error);
  end
endtask

// Records of one channel through the FIFO: a reader that keeps up, then one that stops
// until the FIFO overruns, then drains it
int unsigned records_checked;
int unsigned dump_records;
int unsigned meas_records;
longint last_dump_index;

function automatic bit check_record(logic [63:0] word[16], int c, output bit is_dump);
  bit ok;
  is_dump = word[0][7:0] == 8'h02;
  ok = 0;
  if (word[0][7:0] == 8'h02) begin
    foreach (models[c].expected[k]) begin
      lgn_dump_exp want;
      logic [63:0] first;
      want = models[c].expected[k];
      if (longint'(word[1]) != longint'(want.dump.index)) continue;
      first = {16'd0, want.dump.epoch, 6'd0, want.dump.aid_on, want.dump.partial, 4'd0,
               want.dump.gen, 2'd0, want.dump.chan, 8'h02};
      ok = word[0] == first && word[15] == 0;
      ok &= word[2] == {32'(want.dump.aid_freq), 2'd0, want.dump.pilot.sec_sync,
                        want.dump.pilot.sec_chip, 2'd0, want.dump.pilot.sec_index, 2'd0,
                        want.dump.data.sec_sync, want.dump.data.sec_chip, 2'd0,
                        want.dump.data.sec_index};
      for (int t = 0; t < NumTaps; t++)
      if (want.defined[t]) ok &= word[3+t] == {32'(want.dump.acc[t].q), 32'(want.dump.acc[t].i)};
      break;
    end
    dump_records++;
  end else if (word[0][7:0] == 8'h01) begin
    foreach (models[c].history[h]) begin
      lgn_chan_state_t state;
      state = models[c].history[h];
      if (state.index != longint'(word[1])) continue;
      // the lock status word in [63:32] belongs to tracking and is not compared here
      ok = word[0][31:0] == {3'd0, 5'(models[c].setup.very_early), 4'd0, models[c].gen, 2'd0,
                             6'(c), 8'h01};
      ok &= word[2] == {32'(state.code_pos >> 16), 2'd0, 14'(state.code_pos >> 48),
                        16'(state.epoch_ve)};
      ok &= word[3] == {16'd0, 48'(state.theta)};
      ok &= word[4] == 64'(longint'(state.cycles));
      ok &= word[5] == 64'(state.freq);
      for (int w = 6; w < 16; w++) ok &= word[w] == 0;
    end
    meas_records++;
  end
  records_checked++;
  return ok;
endfunction

task automatic read_and_check(int c, output longint index, output bit is_dump);
  logic [63:0] word[16];
  bit ok;
  host.read_record(word);
  feed_models(raw_count);
  ok = check_record(word, c, is_dump);
  index = longint'(word[1]);
  results.check(ok, $sformatf(
                "record kind %0d of chan %0d for sample %0d does not match the model",
                word[0][7:0],
                word[0][13:8],
                word[1]
                ));
endtask

function automatic int unsigned model_records_between(int c, longint after, longint upto);
  int unsigned count;
  count = 0;
  foreach (models[c].expected[k])
  if (models[c].expected[k].dump.index > after && models[c].expected[k].dump.index < upto) count++;
  foreach (models[c].history[h])
  if (models[c].history[h].index > after && models[c].history[h].index < upto) count++;
  return count;
endfunction

task automatic start_record_channel(int c, output longint start, output lgn_signal s);
  lgn_code code;
  lgn_chan_setup setup;
  code = lgn_ca_codes::make(7, CodeChips);
  s = add_signal("g07", code, 1300.0, 2.5, 52.0);
  start = future_index(4000);
  setup = lgn_scenario::follow(s, c, start, index_offset, front_end.count, if_word);
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  setup.record_en = 1;
  models[c].history_from = start + 2000;
  models[c].history_to = start + 200 * MeasPeriod;
  models[c].history_stride = MeasPeriod;
  host.write_ok(RegionMeasDma + 20'h004, MeasPeriod);
  host.write_ok(RegionMeasDma + 20'h008, 32'(start + 2000));
  host.write_ok(RegionMeasDma + 20'h00C, 32'((start + 2000) >> 32));
  start_channel(setup);
  host.write_ok(RegionMeasDma + 20'h000, 32'h1);
endtask

task automatic test_records();
  int c;
  longint start, index, last_stored;
  lgn_signal s;
  logic [31:0] value, drops;
  bit is_dump;
  real epoch_len;
  c = 5;
  bring_up();
  epoch_len = epoch_samples(CodeChips);
  host.write_ok(20'h014, (32'h1 << IrqRecordFifo) | (32'h1 << IrqMeasRecord));
  host.write_ok(FifoCtrl, 1);
  start_record_channel(c, start, s);

  // a reader that keeps up for about 1.5 ms
  while (raw_count - index_offset < start + 2000 + MeasPeriod + MeasPeriod / 2) begin
    host.read_ok(FifoStatus, value);
    if (value[6:0] > 0) read_and_check(c, index, is_dump);
    else wait_samples(200);
  end
  results.check(meas_records >= 2 && dump_records >= 20, $sformatf(
                "%0d measurement and %0d dump records while reading", meas_records, dump_records));
  host.read_expect(20'h010, 32'h1 << IrqMeasRecord, 32'h1 << IrqMeasRecord);
  host.read_expect(FifoStatus, 0, 32'h1_0000);

  // a record read half-way shows its word index
  wait_samples(longint'(2.0 * epoch_len));
  host.read_ok(FifoData, value);
  host.read_ok(FifoData, value);
  host.read_ok(FifoData, value);
  host.read_ok(FifoStatus, value);
  results.check(value[12:8] == 3 && value[6:0] >= 1, $sformatf(
                "FIFO_STATUS 0x%08h after three words of a record", value));
  for (int w = 3; w < 32; w++) host.read_ok(FifoData, value);

  // no reading: the FIFO fills, then overruns
  while (1) begin
    host.read_ok(FifoStatus, value);
    if (value[6:0] == 7'(FifoRecords)) break;
    wait_samples(longint'(epoch_len));
  end
  wait_samples(longint'(6.0 * epoch_len));
  host.read_ok(FifoStatus, value);
  host.read_ok(FifoDropCount, drops);
  results.check(value[6:0] == 7'(FifoRecords) && value[16] && drops >= 5, $sformatf(
                "FIFO_STATUS 0x%08h and %0d drops after six epochs full", value, drops));
  host.read_expect(20'h010, 32'h1 << IrqRecordFifo, 32'h1 << IrqRecordFifo);
  results.check(irq === 1'b1, "irq_o low with RECORD_FIFO set and enabled");

  // drain: the 64 stored records are in order, then the drops leave a gap
  last_stored = -1;
  for (int k = 0; k < FifoRecords; k++) begin
    read_and_check(c, index, is_dump);
    results.check(index >= last_stored, $sformatf(
                  "record for sample %0d after one for sample %0d", index, last_stored));
    last_stored = index;
  end
  host.read_ok(FifoDropCount, drops);
  wait_samples(longint'(1.5 * epoch_len));
  read_and_check(c, index, is_dump);
  results.check(model_records_between(c, last_stored, index) == drops, $sformatf(
                "%0d records missing between samples %0d and %0d, FIFO_DROP_COUNT says %0d",
                model_records_between(
                    c, last_stored, index
                ),
                last_stored,
                index,
                drops
                ));

  // OVERRUN and the counter clear, and the interrupt falls
  host.write_ok(FifoStatus, 32'h1_0000);
  host.write_ok(FifoDropCount, 0);
  host.write_ok(20'h010, 32'h1 << IrqRecordFifo);
  host.read_expect(FifoStatus, 0, 32'h1_0000);
  host.read_expect(FifoDropCount, 0);
  host.write_ok(FifoCtrl, 0);
  host.write_ok(20'h010, 32'hFFFF_FFFF);
  repeat (4) @(posedge clk);
  results.check(irq === 1'b0, "irq_o high after the status bits were cleared");
  $display("%0d records checked, %0d dump and %0d measurement", records_checked, dump_records,
           meas_records);
endtask

// Reset in mid-traffic, an access whose setup falls in reset, and the block afterwards
task automatic test_reset();
  int c;
  longint start;
  lgn_signal s;
  logic [31:0] value;
  bit error;
  c = 17;
  bring_up();
  host.write_ok(FifoCtrl, 1);
  host.write_ok(20'h014, 32'h1 << IrqRecordFifo);
  start_record_channel(c, start, s);
  wait_index(start + longint'(10.0 * epoch_samples(CodeChips)));

  // APB traffic cut by reset
  fork
    begin
      fork
        begin
          forever begin
            host.read(FifoData, value, error);
            host.write(20'h030, 32'h1357_9BDF, error);
          end
        end
        begin
          repeat (rng.range(5, 40)) @(posedge clk);
          #1 rst_n = 0;
        end
      join_any
      disable fork;
    end
  join
  strobes_on = 0;
  host.idle();
  repeat (6) @(posedge clk);
  reset_models();

  // setup cycle of a read in reset, released in its access phase
  apb.psel <= 1;
  apb.penable <= 0;
  apb.pwrite <= 0;
  apb.paddr <= 20'h000;
  @(posedge clk);
  apb.penable <= 1;
  @(negedge clk);
  rst_n = 1;
  begin
    int unsigned waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (apb.pready !== 1'b1 && waited < 100);
    results.check(apb.pready === 1'b1 && !apb.pslverr && apb.prdata == 32'h4C47_4E53, $sformatf(
                  "read held over the end of reset: pready %b pslverr %b prdata 0x%08h",
                  apb.pready,
                  apb.pslverr,
                  apb.prdata
                  ));
    apb.psel <= 0;
    apb.penable <= 0;
  end

  // an access in the first cycle after that one, then the reset state
  host.max_gap = 0;
  host.read_expect(FifoStatus, 0);
  host.max_gap = 2;
  host.read_expect(FifoCtrl, 0);
  host.read_expect(FifoDropCount, 0);
  host.read_expect(20'h010, 0);
  host.read_expect(20'h030, 0);
  host.read_expect(RegionChannel + 20'(c * 'h100) + 20'hA0, 0, 32'h3);
  host.read_err(FifoData);

  // records flow again after the set-up is repeated
  bring_up();
  host.write_ok(FifoCtrl, 1);
  start_record_channel(c, start, s);
  wait_index(start + 2000 + longint'(3.5 * epoch_samples(CodeChips)));
  for (int k = 0; k < 3; k++) begin
    longint index;
    bit is_dump;
    read_and_check(c, index, is_dump);
  end
  results.check(dump_records >= 2 && records_checked == 3, $sformatf(
                "%0d dump records among the %0d read after the reset", dump_records, records_checked));
endtask

// One channel closes its loops with host gain sets, a 1-state FLL for pull-in and then the
// FLL-assisted 3-state PLL, and is followed through the records in the FIFO
localparam int LoopChan = 9;
localparam real LoopCn0 = 58.0;
localparam real LoopDoppler = 1200.0;
localparam real LoopStartError = -80.0;
localparam int LoopPullInEpochs = 49;
localparam int LoopSettleEpochs = 120;
localparam int LoopEpochs = 290;
localparam real LoopQuadratureBound = 0.25;
localparam real LoopRecordFreqBound = 300.0;
localparam real LoopCycleBound = 0.125;

task automatic gain_set(logic [31:0] cfg, real gc, real gf, real gr, real hf, real dp);
  host.write_ok(RegionTrackGlobal + 20'h000, cfg);
  host.write_ok(RegionTrackGlobal + 20'h004, (gc > 0.0) ? gain_word(gc) : 0);
  host.write_ok(RegionTrackGlobal + 20'h008, (gf > 0.0) ? gain_word(gf) : 0);
  host.write_ok(RegionTrackGlobal + 20'h00C, (gr > 0.0) ? gain_word(gr) : 0);
  host.write_ok(RegionTrackGlobal + 20'h010, (hf > 0.0) ? gain_word(hf) : 0);
  host.write_ok(RegionTrackGlobal + 20'h014, 0);
  host.write_ok(RegionTrackGlobal + 20'h018, (dp > 0.0) ? gain_word(dp) : 0);
  host.write_ok(RegionTrackGlobal + 20'h01C, 0);
endtask

task automatic test_closed_loop();
  lgn_code code;
  lgn_signal s;
  lgn_chan_setup setup;
  longint start, handover, locked_from, first_raw;
  real epoch_len, ti, ts, w0, phase0, freq0, cycle_offset;
  real quad_sum, inphase_sum;
  int unsigned quad_count, meas_count;
  bit offset_set;
  logic [31:0] value;

  bring_up();
  epoch_len = epoch_samples(CodeChips);
  ti = epoch_len / LgnSampleRate;
  ts = 1.0 / LgnSampleRate;
  code = lgn_ca_codes::make(5, CodeChips);
  s = add_signal("g05", code, LoopDoppler, 0.0, LoopCn0);
  s.bit_epochs = 20;
  s.data_bits = new[50];
  foreach (s.data_bits[k]) s.data_bits[k] = rng.coin(0.5);
  first_raw = front_end.count;
  phase0 = s.carrier_phase;
  freq0 = s.carrier_cps;
  start = future_index(4000);
  setup = lgn_scenario::follow(s, LoopChan, start, index_offset, front_end.count, if_word);
  setup.carr_freq += lgn_band_info::word48(LoopStartError / LgnSampleRate);
  lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
  setup.compute_start_states();
  setup.record_en = 1;

  host.write_ok(FifoCtrl, 1);
  host.write_ok(RegionMeasDma + 20'h004, MeasPeriod);
  host.write_ok(RegionMeasDma + 20'h008, 32'(start + 1000));
  host.write_ok(RegionMeasDma + 20'h00C, 32'((start + 1000) >> 32));
  gain_set(32'h0101_1001, 0.0, 0.0, 0.0, 4.0 * 250.0 * ti * ts / (ti / 2.0),
           2.0 * (4.0 * 20.0) * 0.5 * ts);
  host.write_ok(RegionTrackChannel + 20'(LoopChan * 'h100) + 20'h04, 32'(generation[LoopChan] + 1));
  start_channel(setup);
  host.write_ok(RegionMeasDma + 20'h000, 32'h1);

  // records are read as they come; the FLL-assisted PLL set goes in after 49 epochs
  handover = -1;
  locked_from = longint'(1) << 62;
  quad_sum = 0.0;
  inphase_sum = 0.0;
  quad_count = 0;
  meas_count = 0;
  offset_set = 0;
  cycle_offset = 0.0;
  while (raw_count - index_offset < start + longint'(LoopEpochs * epoch_len)) begin
    if (handover < 0 && raw_count - index_offset >= start + longint'(LoopPullInEpochs * epoch_len))
    begin
      w0 = 1000.0 / 0.7845;
      host.write_ok(RegionTrackChannel + 20'(LoopChan * 'h100) + 20'h00, 32'h10);
      gain_set(32'h0101_3101, 2.4 * w0 * ts, 1.1 * w0 * w0 * ti * ts, w0 * w0 * w0 * ti * ts * ts,
               4.0 * 20.0 * ti * ts / (ti / 2.0), 2.0 * (4.0 * 20.0) * 0.5 * ts);
      host.write_ok(RegionTrackChannel + 20'(LoopChan * 'h100) + 20'h04, 32'(generation[LoopChan]));
      handover = raw_count - index_offset;
      locked_from = handover + longint'(LoopSettleEpochs * epoch_len);
    end
    host.read_ok(FifoStatus, value);
    if (value[6:0] == 0) begin
      wait_samples(400);
      continue;
    end
    begin
      logic [63:0] word[16];
      longint n;
      host.read_record(word);
      n = longint'(word[1]);
      if (n < locked_from) continue;
      if (word[0][7:0] == 8'h02) begin
        quad_sum += magnitude(real'($signed(word[3+TapDataP][63:32])));
        inphase_sum += magnitude(real'($signed(word[3+TapDataP][31:0])));
        quad_count++;
      end else if (word[0][7:0] == 8'h01) begin
        real j, truth, nco, freq_error;
        j = real'(n + index_offset - first_raw);
        truth = phase0 + freq0 * j;
        nco = real'($signed(word[4])) + real'(word[3][47:0]) / 281474976710656.0;
        freq_error = (real'($signed(word[5])) / 281474976710656.0 - freq0) * LgnSampleRate;
        if (!offset_set) begin
          cycle_offset = truth - nco;
          offset_set = 1;
        end
        $display("measurement %0d: carrier %0.4f cycles from its first locked value, error %0.1f Hz",
                 n, truth - nco - cycle_offset, freq_error);
        results.check(magnitude(truth - nco - cycle_offset) < LoopCycleBound, $sformatf(
                      "measurement %0d: carrier count off the signal by %0.4f cycles", n,
                      truth - nco - cycle_offset));
        results.check(magnitude(freq_error) < LoopRecordFreqBound, $sformatf(
                      "measurement %0d: frequency off the signal by %0.1f Hz", n, freq_error));
        meas_count++;
      end
    end
  end
  $display("locked: sum |Q| / sum |I| of the prompt %0.3f over %0d dump records, %0d measurements",
           quad_sum / inphase_sum, quad_count, meas_count);
  results.check(quad_count > 100 && quad_sum < LoopQuadratureBound * inphase_sum, $sformatf(
                "prompt |Q| / |I| %0.3f over %0d dump records", quad_sum / inphase_sum, quad_count));
  results.check(meas_count >= 4, $sformatf("%0d measurement records after lock", meas_count));
  host.read_expect(20'h048, 0, 32'hFFFF);
  host.read_expect(FifoDropCount, 0);
endtask

task automatic run_test(string name);
  case (name)
    "compact_apb": test_apb();
    "compact_records": test_records();
    "compact_reset": test_reset();
    "compact_closed_loop": test_closed_loop();
    default: results.fail($sformatf("no test named %s", name));
  endcase
endtask
