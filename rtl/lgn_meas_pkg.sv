// Record layouts and settings of the measurement and DMA unit
package lgn_meas_pkg;

  import lgn_pkg::*;

  // Ring and record geometry
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned BeatsPerRecord = RecordBytes / BeatBytes;
  localparam int unsigned BeatW = $clog2(BeatsPerRecord);
  localparam int unsigned RecordBits = RecordBytes * 8;
  localparam int unsigned RingPtrW = 32;
  localparam int unsigned PageW = 12;
  localparam int unsigned RecordOffsetW = $clog2(RecordBytes);
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned OutstandingW = $clog2(MaxOutstanding + 1);
  localparam int unsigned SeqW = 4;

  // Dump record buffer: one 256-bit line is a quarter record
  localparam int unsigned DumpBufRecords = 64;
  localparam int unsigned DumpRecW = $clog2(DumpBufRecords);
  localparam int unsigned LineW = 256;
  localparam int unsigned LinesPerRecord = RecordBits / LineW;
  localparam int unsigned WordsPerLine = LineW / AxiDataW;
  localparam int unsigned LineSelW = $clog2(LinesPerRecord);
  localparam int unsigned WordSelW = $clog2(WordsPerLine);

  // Counters
  localparam int unsigned DropCountW = 16;

  // Record kinds in byte 0 of every record
  localparam logic [7:0] KindMeas = 8'h01;
  localparam logic [7:0] KindDump = 8'h02;

  // Register offsets inside the 0x02000 region
  localparam logic [11:0] RegTbCtrl = 12'h000;
  localparam logic [11:0] RegTbPeriod = 12'h004;
  localparam logic [11:0] RegTbFirstLo = 12'h008;
  localparam logic [11:0] RegTbFirstHi = 12'h00C;
  localparam logic [11:0] RegDmaCtrl = 12'h020;
  localparam logic [11:0] RegDmaStatus = 12'h024;
  localparam logic [11:0] RegRingBaseLo = 12'h028;
  localparam logic [11:0] RegRingBaseHi = 12'h02C;
  localparam logic [11:0] RegRingSize = 12'h030;
  localparam logic [11:0] RegWritePtr = 12'h034;
  localparam logic [11:0] RegReadPtr = 12'h038;
  localparam logic [11:0] RegThreshold = 12'h03C;
  localparam logic [11:0] RegRingDropCount = 12'h040;
  localparam logic [11:0] RegMeasOverrunCount = 12'h044;
  localparam logic [11:0] RegDumpDropCount = 12'h048;

  // Record FIFO of the compact build
  localparam int unsigned FifoRecords = 64;
  localparam logic [11:0] RegFifoCtrl = 12'h080;
  localparam logic [11:0] RegFifoStatus = 12'h084;
  localparam logic [11:0] RegFifoData = 12'h088;
  localparam logic [11:0] RegFifoDropCount = 12'h08C;

  typedef logic [RingPtrW-1:0] ring_ptr_t;
  typedef logic [RecordBits-1:0] record_t;

  typedef enum logic [1:0] {
    RingIdle = 2'd0,
    RingRun  = 2'd1,
    RingStop = 2'd2
  } ring_state_e;

  typedef struct packed {
    logic enable;
    logic [AxiAddrW-1:PageW] base;
    ring_ptr_t size;
    ring_ptr_t threshold;
    ring_ptr_t read_ptr;
  } ring_cfg_t;

  typedef struct packed {
    ring_state_e state;
    logic error;
    logic [1:0] error_resp;
    logic [OutstandingW-1:0] outstanding;
    ring_ptr_t write_ptr;
  } ring_status_t;

  // Sign extension to a 32-bit field
  function automatic logic [31:0] sext_acc(logic [AccW-1:0] value);
    return {{(32 - AccW) {value[AccW-1]}}, value};
  endfunction

  // Measurement record, little-endian 64-bit words
  function automatic record_t build_meas_record(meas_shadow_t shadow, chan_t chan,
                                                sample_index_t index);
    record_t record;
    logic unused_running;
    unused_running = shadow.running;
    record = '0;
    record[7:0] = KindMeas;
    record[13:8] = chan;
    record[19:16] = shadow.gen;
    record[28:24] = shadow.very_early_spacing;
    record[63:32] = shadow.lock_status;
    record[64+:64] = index;
    record[128+:16] = shadow.epoch;
    record[144+:14] = shadow.chip;
    record[160+:32] = shadow.code_frac[CodeFracW-1-:32];
    record[192+:48] = shadow.carr_phase;
    record[256+:64] = {{(64 - CarrCycleW) {shadow.carr_cycles[CarrCycleW-1]}}, shadow.carr_cycles};
    record[320+:64] = {{(64 - CarrFreqW) {shadow.carr_freq[CarrFreqW-1]}}, shadow.carr_freq};
    return record;
  endfunction

  // Dump record, little-endian 64-bit words
  function automatic record_t build_dump_record(epoch_dump_t dump);
    record_t record;
    logic unused_record_en;
    unused_record_en = dump.record_en;
    record = '0;
    record[7:0] = KindDump;
    record[13:8] = dump.chan;
    record[19:16] = dump.gen;
    record[24] = dump.partial;
    record[25] = dump.aid_on;
    record[32+:16] = dump.epoch;
    record[64+:64] = dump.index;
    record[128+:10] = dump.data.sec_index;
    record[140] = dump.data.sec_chip;
    record[141] = dump.data.sec_sync;
    record[144+:10] = dump.pilot.sec_index;
    record[156] = dump.pilot.sec_chip;
    record[157] = dump.pilot.sec_sync;
    record[160+:32] = $unsigned(dump.aid_rate);
    record[960+:64] = {{(64 - AidFreqW) {dump.aid_freq[AidFreqW-1]}}, dump.aid_freq};
    for (int unsigned tap = 0; tap < NumTaps; tap++) begin
      record[(3+tap)*64+:32] = sext_acc($unsigned(dump.acc[tap].i));
      record[(3+tap)*64+32+:32] = sext_acc($unsigned(dump.acc[tap].q));
    end
    return record;
  endfunction

endpackage
