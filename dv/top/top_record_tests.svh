// Record and DMA tests, included in tb_top

localparam logic [39:0] RingBase = 40'h12_3456_7000;

typedef struct {
  int unsigned dump_records;
  int unsigned meas_records;
  longint unsigned read_ptr;
} ring_reader_t;

ring_reader_t reader;
longint meas_index;
longint meas_other = -1;
int unsigned meas_expected;

function automatic logic [63:0] ring_word(longint unsigned slot, int w);
  longint unsigned address;
  address = longint'(RingBase) + slot + 8 * w;
  return memory.mem.exists(address >> 3) ? memory.mem[address>>3] : 64'hDEAD_DEAD_DEAD_DEAD;
endfunction

// One dump record against the expected dump of the same channel and index
function automatic void check_dump_record(longint unsigned slot);
  logic [63:0] word[16];
  int c;
  bit found;
  for (int w = 0; w < 16; w++) word[w] = ring_word(slot, w);
  c = int'(word[0][13:8]);
  found = 0;
  for (int k = 0; k < record_expected[c].size(); k++) begin
    lgn_dump_exp want;
    bit ok;
    logic [63:0] first;
    want = record_expected[c][k];
    if (word[1] != want.dump.index) continue;
    found = 1;
    first = {
      16'd0,
      want.dump.epoch,
      6'd0,
      want.dump.aid_on,
      want.dump.partial,
      4'd0,
      want.dump.gen,
      2'd0,
      want.dump.chan,
      8'h02
    };
    ok = word[0] == first;
    ok &= word[2] == {32'(want.dump.aid_rate), 2'd0, want.dump.pilot.sec_sync, want.dump.pilot.sec_chip,
                      2'd0, want.dump.pilot.sec_index, 2'd0, want.dump.data.sec_sync,
                      want.dump.data.sec_chip, 2'd0, want.dump.data.sec_index};
    for (int t = 0; t < NumTaps; t++)
    if (want.defined[t]) ok &= word[3+t] == {32'(want.dump.acc[t].q), 32'(want.dump.acc[t].i)};
    ok &= word[15] == 64'(want.dump.aid_freq);
    results.check(ok, $sformatf(
                  "dump record at slot 0x%0h: %s (word 0 0x%016h)", slot, want.describe(), word[0]
                  ));
    record_expected[c].delete(k);
    break;
  end
  if (!found)
    results.fail($sformatf(
                 "dump record at slot 0x%0h: chan %0d index %0d was not expected", slot, c, word[1]
                 ));
  reader.dump_records++;
endfunction

// One measurement record against the model state of the measurement sample
function automatic void check_meas_record(longint unsigned slot);
  logic [63:0] word[16];
  int c;
  bit found;
  for (int w = 0; w < 16; w++) word[w] = ring_word(slot, w);
  c = int'(word[0][13:8]);
  found = 0;
  results.check(
      word[1] == meas_index || word[1] == meas_other, $sformatf(
      "measurement record of chan %0d for sample %0d, expected %0d", c, word[1], meas_index));
  foreach (models[c].history[h]) begin
    lgn_chan_state_t state;
    logic [63:0] expected[6];
    bit ok;
    state = models[c].history[h];
    if (state.index != longint'(word[1])) continue;
    found = 1;
    expected[0] = {
      16'd0, 16'h0100, 3'd0, 5'(models[c].setup.very_early), 4'd0, models[c].gen, 2'd0, 6'(c), 8'h01
    };
    expected[1] = 64'(state.index);
    expected[2] = {32'(state.code_pos >> 16), 2'd0, 14'(state.code_pos >> 48), 16'(state.epoch_ve)};
    expected[3] = {16'd0, 48'(state.theta)};
    expected[4] = 64'(longint'(state.cycles));
    expected[5] = 64'(state.freq);
    ok = 1;
    for (int w = 0; w < 6; w++) ok &= word[w] == expected[w];
    for (int w = 6; w < 16; w++) ok &= word[w] == 0;
    results.check(ok, $sformatf("measurement record of chan %0d at slot 0x%0h", c, slot));
    if (!ok)
      for (int w = 0; w < 6; w++)
      $display("  word %0d seen 0x%016h want 0x%016h", w, word[w], expected[w]);
  end
  if (!found) results.fail($sformatf("measurement record of chan %0d has no model state", c));
  reader.meas_records++;
endfunction

// Software side: consume the records up to WRITE_PTR and move READ_PTR on
task automatic consume_records(longint unsigned ring_size);
  logic [31:0] write_ptr;
  host.read_ok(RegionMeasDma + 20'h034, write_ptr);
  feed_models(raw_count - 1);
  while (reader.read_ptr != write_ptr) begin
    logic [63:0] first;
    first = ring_word(reader.read_ptr, 0);
    if (first[7:0] == 8'h02) check_dump_record(reader.read_ptr);
    else if (first[7:0] == 8'h01) check_meas_record(reader.read_ptr);
    else
      results.fail($sformatf("record at slot 0x%0h has kind 0x%02h", reader.read_ptr, first[7:0]));
    reader.read_ptr = (reader.read_ptr + 128) % ring_size;
  end
  host.write_ok(RegionMeasDma + 20'h038, 32'(reader.read_ptr));
endtask

task automatic setup_ring(longint unsigned ring_size);
  host.write_ok(RegionMeasDma + 20'h028, RingBase[31:0]);
  host.write_ok(RegionMeasDma + 20'h02C, {24'd0, RingBase[39:32]});
  host.write_ok(RegionMeasDma + 20'h030, 32'(ring_size));
  host.read_expect(RegionMeasDma + 20'h034, 0);
  host.write_ok(RegionMeasDma + 20'h020, 32'h1);
  host.read_expect(RegionMeasDma + 20'h024, 32'h1, 32'h7);
  reader.read_ptr = 0;
  reader.dump_records = 0;
  reader.meas_records = 0;
endtask

// Channels that start before a measurement, with dump records on some of them
task automatic start_record_channels(int count, longint start, ref lgn_chan_setup setups[$],
                                     input bit dump_records = 1);
  for (int k = 0; k < count; k++) begin
    lgn_code code;
    lgn_signal s;
    lgn_chan_setup setup;
    code = lgn_ca_codes::make(k + 1, 63);
    s = add_signal($sformatf("g%0d", k + 1), 0, code, null, 300.0 * k - 900.0, 3.7 * k, Cn0);
    setup = follow(s, 7 * k + 3, start + 13 * k, 3, 6 + k % 3);
    lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
    setup.compute_start_states();
    setup.record_en = dump_records && (k % 4 != 3);
    configure(setup);
    start_channel(setup);
    setups.push_back(setup);
  end
endtask

// Dump and measurement records in a ring that wraps, with AXI backpressure
task automatic test_dump_records();
  lgn_chan_setup setups[$];
  longint start;
  int unsigned leftover;
  bring_up();
  memory.ready_percent = 50;
  memory.max_latency   = 60;
  setup_ring(32'h1000);
  start = future_index(600);
  start_record_channels(8, start, setups);

  // one measurement two epochs in
  meas_index = start + longint'(2.2 * epoch_samples(0, 63));
  foreach (models[c]) begin
    models[c].history_from = meas_index;
    models[c].history_to   = meas_index;
  end
  host.write_ok(RegionMeasDma + 20'h008, 32'(meas_index));
  host.write_ok(RegionMeasDma + 20'h00C, 32'(meas_index >> 32));
  host.write_ok(RegionMeasDma + 20'h000, 32'h1);

  for (int k = 0; k < 10; k++) begin
    wait_samples(longint'(0.5 * epoch_samples(0, 63)));
    consume_records(32'h1000);
  end
  wait_samples(800);
  consume_records(32'h1000);

  results.check(reader.meas_records == 8, $sformatf(
                "%0d measurement records, expected 8", reader.meas_records));
  host.read_expect(20'h010, 32'h10, 32'h3F0);
  host.read_expect(RegionMeasDma + 20'h040, 0);
  host.read_expect(RegionMeasDma + 20'h048, 0);
  leftover = 0;
  foreach (record_expected[c])
    for (int k = 0; k < record_expected[c].size(); k++)
      if (models[c].setup != null && models[c].setup.record_en &&
          record_expected[c][k].dump.index + 600 < raw_count - index_offset)
        leftover++;
  results.check(leftover == 0, $sformatf("%0d dump records never reached the ring", leftover));
  results.check(reader.dump_records >= 20, $sformatf("only %0d dump records", reader.dump_records));
endtask

// An error response stops the DMA at the failed slot; software restarts it there
task automatic test_dma_error(lgn_axi_resp_e error = AxiSlvErr);
  lgn_chan_setup setups[$];
  longint start;
  logic [31:0] status;
  int polls;
  bring_up();
  memory.error_at[longint'(RingBase)+5*128] = error;
  host.write_ok(20'h014, 32'h40);
  setup_ring(32'h2000);
  start = future_index(600);
  start_record_channels(6, start, setups);

  // wait for the DMA to stop on its own
  polls = 0;
  do begin
    wait_samples(200);
    host.read_ok(RegionMeasDma + 20'h024, status);
    polls++;
  end while ((status[2] == 0 || status[1:0] != 0) && polls < 100);
  results.check(status[2] == 1 && status[5:4] == 2'(error) && status[1:0] == 0, $sformatf(
                "DMA_STATUS 0x%08h after an error response", status));
  host.read_expect(RegionMeasDma + 20'h034, 5 * 128);
  host.read_expect(RegionMeasDma + 20'h020, 0, 32'h1);
  host.read_expect(20'h010, 32'h40, 32'h40);
  results.check(irq == 1, "irq_o low after a DMA error");
  consume_records(32'h2000);
  results.check(reader.dump_records == 5, $sformatf(
                "%0d records before the failed slot", reader.dump_records));

  // the cause is removed and the DMA restarts in the failed slot
  memory.error_at.delete();
  host.write_ok(RegionMeasDma + 20'h020, 32'h1);
  host.read_expect(RegionMeasDma + 20'h024, 32'h1, 32'h7);
  wait_samples(longint'(2.5 * epoch_samples(0, 63)));
  consume_records(32'h2000);
  results.check(reader.dump_records >= 10, $sformatf(
                "only %0d records after the restart", reader.dump_records));
endtask

// A measurement of 64 running channels into a 4 KB ring that software does not read:
// channels 0 to 30 fill slots 0 to 30 and the other 33 records are dropped
task automatic test_ring_full();
  lgn_chan_setup setup;
  lgn_code code;
  longint start;
  logic [1:0] resp;
  bring_up();
  code  = lgn_ca_codes::make(1, 63);
  start = future_index(5000);
  for (int c = 0; c < NumChannels; c++) begin
    setup = new(c);
    setup.code_len = 63;
    setup.start_index = start;
    setup.carr_freq = lgn_band_info::word48(IfL1 + 100.0 * c / LgnSampleRate);
    setup.code_ratio = lgn_band_info::code_ratio(0);
    setup.code_freq = lgn_band_info::word48(1.023e6 / LgnSampleRate);
    setup.chip = c % 61;
    setup.code_frac = 64'(c) << 40;
    setup.very_early = 1 + c % 16;
    setup.early = 1;
    lgn_scenario::set_comp(setup.comp[0], code, 0, 0);
    setup.compute_start_states();
    configure(setup);
    start_channel(setup);
  end
  results.check(raw_count - index_offset < start, "channels were started after their start index");

  setup_ring(32'h1000);
  host.write_ok(RegionMeasDma + 20'h03C, 32'h800);
  meas_index = start + 1000;
  foreach (models[c]) begin
    models[c].history_from = meas_index;
    models[c].history_to   = meas_index;
  end
  host.write_ok(RegionMeasDma + 20'h008, 32'(meas_index));
  host.write_ok(RegionMeasDma + 20'h00C, 32'(meas_index >> 32));
  host.write_ok(RegionMeasDma + 20'h000, 32'h1);
  wait_index(meas_index + 800);

  host.read_expect(RegionMeasDma + 20'h034, 32'hF80);
  host.read_expect(RegionMeasDma + 20'h040, 33);
  host.read_expect(20'h010, 32'hA0, 32'hA0);
  feed_models(raw_count - 1);
  for (int k = 0; k < 31; k++) begin
    logic [63:0] first;
    first = ring_word(128 * k, 0);
    results.check(first[7:0] == 8'h01 && first[13:8] == 6'(k), $sformatf(
                  "slot %0d holds kind %0d chan %0d", k, first[7:0], first[13:8]));
    check_meas_record(128 * k);
  end

  // READ_PTR only moves over written records
  host.write(RegionMeasDma + 20'h038, 32'h1000, resp);
  results.check(resp == AxiSlvErr, "READ_PTR beyond the ring was taken");
  host.write(RegionMeasDma + 20'h038, 32'h0040, resp);
  results.check(resp == AxiSlvErr, "READ_PTR off a slot boundary was taken");
  host.write_ok(RegionMeasDma + 20'h038, 32'hF00);
  host.write(RegionMeasDma + 20'h038, 32'h0080, resp);
  results.check(resp == AxiSlvErr, "READ_PTR beyond WRITE_PTR was taken");
  host.read_expect(RegionMeasDma + 20'h038, 32'hF00);
  host.write_ok(RegionMeasDma + 20'h038, 32'hF80);
  host.read_expect(RegionMeasDma + 20'h038, 32'hF80);
endtask

// Disable with bursts outstanding: STATE reads stopping, then idle, and WRITE_PTR
// covers every record whose response came back
task automatic test_dma_disable();
  lgn_chan_setup setups[$];
  longint start;
  logic [31:0] status;
  logic [31:0] write_ptr;
  int polls;
  bit saw_stopping;
  bring_up();
  memory.ready_percent = 30;
  memory.max_latency   = 400;
  setup_ring(32'h2000);
  start = future_index(600);
  start_record_channels(8, start, setups);
  wait_index(start + longint'(2.3 * epoch_samples(0, 63)));

  // disable while bursts are outstanding
  polls = 0;
  do begin
    host.read_ok(RegionMeasDma + 20'h024, status);
    polls++;
  end while (status[11:8] == 0 && polls < 20000);
  results.check(status[11:8] != 0, "no burst outstanding to disable against");
  host.write_ok(RegionMeasDma + 20'h020, 32'h0);
  polls = 0;
  saw_stopping = 0;
  do begin
    host.read_ok(RegionMeasDma + 20'h024, status);
    if (status[1:0] == 2) saw_stopping = 1;
    polls++;
  end while (status[1:0] != 0 && polls < 2000);
  results.check(status[1:0] == 0 && status[2] == 0 && status[11:8] == 0, $sformatf(
                "DMA_STATUS 0x%08h after a disable", status));
  results.check(saw_stopping, "DMA_STATUS never read stopping with bursts outstanding");
  host.read_ok(RegionMeasDma + 20'h034, write_ptr);
  consume_records(32'h2000);
  results.check(reader.dump_records > 0, "no record before the disable");

  // nothing is written while disabled, and writing resumes at WRITE_PTR
  wait_samples(longint'(1.0 * epoch_samples(0, 63)));
  host.read_expect(RegionMeasDma + 20'h034, write_ptr);
  memory.max_latency = 40;
  host.write_ok(RegionMeasDma + 20'h020, 32'h1);
  wait_samples(longint'(1.5 * epoch_samples(0, 63)));
  consume_records(32'h2000);
  results.check(reader.read_ptr != write_ptr, "no record after the DMA was enabled again");
endtask

// Two measurements with the AXI bus stalled through the first walk: one overrun,
// then the second walk writes every record once the bus moves again
task automatic test_meas_overrun();
  lgn_chan_setup setups[$];
  longint start;
  bring_up();
  memory.ready_percent = 0;
  setup_ring(32'h2000);
  start = future_index(600);
  // measurement records only, because dump records would fill the buffer while the bus stalls
  start_record_channels(8, start, setups, 0);
  meas_index = start + 400;
  meas_other = meas_index + 48000;
  foreach (models[c]) begin
    models[c].history_from = meas_index;
    models[c].history_to = meas_other;
    models[c].history_stride = 48000;
  end
  host.write_ok(RegionMeasDma + 20'h008, 32'(meas_index));
  host.write_ok(RegionMeasDma + 20'h00C, 32'(meas_index >> 32));
  host.write_ok(RegionMeasDma + 20'h000, 32'h1);
  wait_index(meas_other + 100);
  host.read_expect(RegionMeasDma + 20'h044, 1);
  host.read_expect(20'h010, 32'h100, 32'h100);
  memory.ready_percent = 70;
  wait_samples(1000);
  consume_records(32'h2000);
  results.check(
      reader.meas_records >= 8, $sformatf(
      "%0d measurement records, expected the 8 of the second walk at least", reader.meas_records));
  host.read_expect(RegionMeasDma + 20'h044, 1);
endtask
