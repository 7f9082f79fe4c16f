// Unit testbench of the acquisition engine
module tb_acq;
  import lgn_pkg::*;
  import lgn_dv_pkg::*;
  import lgn_dv_acq_pkg::*;

  localparam logic [RegAddrW-1:0] Base = RegionAcq;

  logic clk;
  logic rst_n;
  logic sample_valid;
  iq4_t sample;
  sample_index_t sample_index;
  logic signed [CarrFreqW-1:0] if_l1;
  reg_req_t req;
  reg_rsp_t rsp;
  logic cram_req;
  cram_read_t cram_read;
  logic cram_gnt;
  logic cram_rvalid;
  cram_rdata_t cram_rdata;
  logic done;

  lgn_acq u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .sample_valid_i(sample_valid),
      .sample_i      (sample),
      .sample_index_i(sample_index),
      .if_l1_i       (if_l1),
      .reg_req_i     (req),
      .reg_rsp_o     (rsp),
      .cram_req_o    (cram_req),
      .cram_read_o   (cram_read),
      .cram_gnt_i    (cram_gnt),
      .cram_rvalid_i (cram_rvalid),
      .cram_rdata_i  (cram_rdata),
      .done_o        (done)
  );

  longint cycle;
  lgn_dv_clock #(.DefaultWatchdog(4_000_000)) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  lgn_checker results;
  lgn_rng rng;
  lgn_band_front_end source;
  lgn_cram_shadow cram;
  lgn_acq_model model;
  lgn_acq_config cfg;

  // Conditioned L1 samples, one every eighth cycle, all kept by sample index
  bit samples_on;
  longint next_index;
  int hist_i[$];
  int hist_q[$];

  initial begin
    sample_valid = 0;
    sample = '0;
    sample_index = '0;
    if_l1 = '0;
    samples_on = 0;
    next_index = 0;
    forever begin
      logic signed [3:0] value_i, value_q;
      @(posedge clk);
      sample_valid <= 0;
      if (!samples_on) continue;
      source.next(next_index, rng, value_i, value_q);
      hist_i.push_back(int'(value_i));
      hist_q.push_back(int'(value_q));
      sample_valid <= 1;
      sample <= '{i: value_i, q: value_q};
      sample_index <= sample_index_t'(next_index);
      next_index++;
      repeat (7) begin
        @(posedge clk);
        sample_valid <= 0;
      end
    end
  end

  // Code RAM port: grants after a random wait, data three cycles after the grant
  typedef struct {
    longint due;
    cram_rdata_t data;
  } cram_reply_t;
  cram_reply_t replies[$];
  int unsigned grant_wait;
  int unsigned grant_max;
  int unsigned cram_reads;
  longint edge_count;
  cram_read_t held_read;
  bit held_open;

  initial begin
    cram_gnt = 0;
    cram_rvalid = 0;
    cram_rdata = '0;
    grant_max = 9;
    grant_wait = 0;
    cram_reads = 0;
    edge_count = 0;
    held_open = 0;
  end

  always @(posedge clk) begin
    edge_count++;
    cram_gnt <= 0;
    cram_rvalid <= 0;
    if (!rst_n) begin
      replies.delete();
      held_open <= 0;
    end else begin
      if (replies.size() > 0 && replies[0].due == edge_count) begin
        cram_rvalid <= 1;
        cram_rdata  <= replies[0].data;
        void'(replies.pop_front());
      end
      if (held_open && cram_req && cram_read !== held_read)
        results.fail("code RAM request changed before its grant");
      if (cram_req && !cram_gnt) begin
        held_open <= 1;
        held_read <= cram_read;
        if (grant_wait == 0) begin
          cram_reply_t reply;
          reply.due = edge_count + 3;
          reply.data.tag = cram_read.tag;
          reply.data.data = cram.words.exists(int'(cram_read.addr)) ?
              cram.words[int'(cram_read.addr)] : 32'hDEAD_BEEF;
          replies.push_back(reply);
          cram_gnt <= 1;
          held_open <= 0;
          cram_reads++;
          grant_wait = (grant_max == 0) ? 0 : rng.range(0, grant_max);
        end else grant_wait--;
      end else if (!cram_req) held_open <= 0;
    end
  end

  // Finished commands seen on done_o
  int unsigned done_pulses;
  always @(posedge clk) if (rst_n && done === 1'b1) done_pulses++;

  // Register bus, with the answer bound checked on every access. The master drives and
  // samples on the falling edge with blocking writes, so the request it ends and the one it
  // starts in the same step never race each other in either simulator. The next access may
  // start in the cycle in which the last one was answered.
  int unsigned answer_max;
  realtime last_fall;

  always @(negedge clk) last_fall = $realtime;

  task automatic access(bit write, logic [RegAddrW-1:0] addr, logic [31:0] wdata,
                        output logic [31:0] rdata, output bit error);
    int unsigned waited;
    if ($realtime != last_fall || clk !== 1'b0) @(negedge clk);
    req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (rsp.ready !== 1'b1 && waited < 1000);
    rdata = rsp.rdata;
    error = rsp.error;
    req   = '0;
    if (waited > answer_max) answer_max = waited;
    results.check(waited <= RegAnswerCycles, $sformatf(
                  "access to 0x%05h answered after %0d cycles", addr, waited));
  endtask

  task automatic write_reg(logic [RegAddrW-1:0] offset, logic [31:0] value, bit expect_error = 0);
    logic [31:0] rdata;
    bit error;
    access(1, Base + offset, value, rdata, error);
    results.check(error == expect_error, $sformatf(
                  "write 0x%08h to 0x%03h answered error %0b, expected %0b",
                  value,
                  offset,
                  error,
                  expect_error
                  ));
  endtask

  task automatic read_reg(logic [RegAddrW-1:0] offset, output logic [31:0] value,
                          input bit expect_error = 0);
    bit error;
    access(0, Base + offset, '0, value, error);
    results.check(error == expect_error, $sformatf(
                  "read of 0x%03h answered error %0b, expected %0b", offset, error, expect_error));
  endtask

  task automatic expect_reg(logic [RegAddrW-1:0] offset, logic [31:0] expected, string what,
                            logic [31:0] mask = '1);
    logic [31:0] value;
    read_reg(offset, value);
    results.check((value & mask) == (expected & mask), $sformatf(
                  "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, offset, value & mask,
                  expected & mask));
  endtask

  task automatic write_list(const ref lgn_reg_write_t writes[$]);
    foreach (writes[k]) write_reg(writes[k].addr - Base, writes[k].data);
  endtask

  // Engine control
  task automatic reset_block();
    rst_n <= 0;
    req = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
  endtask

  task automatic status(output logic [31:0] value);
    read_reg(AcqRegStatus, value);
  endtask

  task automatic wait_idle(longint limit, output longint taken);
    logic [31:0] value;
    longint begin_cycle;
    begin_cycle = cycle;
    do begin
      repeat (64) @(posedge clk);
      status(value);
    end while (value[1:0] != 0 && cycle - begin_cycle < limit);
    taken = cycle - begin_cycle;
    results.check(value[1:0] == 0, $sformatf("engine still busy after %0d cycles", taken));
  endtask

  task automatic load_snapshot(int unsigned words);
    write_reg(AcqRegSnapAddr, 0);
    for (int unsigned w = 0; w < words; w++) write_reg(AcqRegSnapData, model.word(w));
  endtask

  task automatic program_search(lgn_acq_config c);
    lgn_reg_write_t writes[$];
    c.search_writes(writes, Base);
    write_list(writes);
    cfg = c;
  endtask

  // Results of the last search against the model, and the lanes when asked
  task automatic check_results(string what, bit lanes = 0);
    logic [31:0] value;
    lgn_acq_result_t r;
    r = model.result;
    $display("%s: model %s", what, model.describe());
    expect_reg(AcqRegPeak, r.peak, {what, " PEAK"});
    expect_reg(AcqRegPeakCell, r.peak_cell, {what, " PEAK_CELL"});
    expect_reg(AcqRegPeakBin, r.peak_bin, {what, " PEAK_BIN"});
    expect_reg(AcqRegPeakFreq, r.peak_freq, {what, " PEAK_FREQ"});
    expect_reg(AcqRegSecond, r.second, {what, " SECOND"});
    expect_reg(AcqRegSecondCell, r.second_cell, {what, " SECOND_CELL"});
    status(value);
    results.check(value[1:0] == 0 && value[4] && value[5] == r.pass && value[6] && !value[7],
                  $sformatf("%s: STATUS 0x%02h, expected idle, done, pass %0b, snapshot valid",
                            what, value[7:0], r.pass));
    read_reg(AcqRegSearchCycles, value);
    results.check(
        longint'(value) >= cfg.pass_cycles() &&
                  longint'(value) <= cfg.pass_cycles() + AcqFixedCycles, $sformatf(
        "%s: SEARCH_CYCLES %0d, expected %0d plus at most %0d",
        what,
        value,
        cfg.pass_cycles(),
        AcqFixedCycles
        ));
    $display("%s: SEARCH_CYCLES %0d for %0d pass cycles", what, value, cfg.pass_cycles());
    if (lanes) check_lanes(what);
  endtask

  task automatic check_lanes(string what);
    logic [31:0] value;
    int unsigned wrong;
    wrong = 0;
    for (int l = 0; l < AcqLanes; l++) begin
      read_reg(AcqRegLaneData, value);
      if (value != model.lanes[l]) begin
        if (wrong < 5)
          $display("%s: lane %0d reads %0d, expected %0d", what, l, value, model.lanes[l]);
        wrong++;
      end
    end
    results.check(wrong == 0, $sformatf("%s: %0d of %0d lanes differ", what, wrong, AcqLanes));
    read_reg(AcqRegLaneData, value);
    results.check(value == model.lanes[0], $sformatf(
                  "%s: lane read after lane 511 gave %0d, lane 0 holds %0d",
                  what,
                  value,
                  model.lanes[0]
                  ));
  endtask

  // One search of the present snapshot, from command to results
  task automatic search(lgn_acq_config c, string what, bit lanes = 0);
    int unsigned pulses_before;
    longint taken;
    program_search(c);
    model.search(c, cram);
    pulses_before = done_pulses;
    write_reg(AcqRegCtrl, AcqCmdSearch);
    wait_idle(c.pass_cycles() + 20000, taken);
    results.check(done_pulses == pulses_before + 1, $sformatf(
                  "%s: %0d done pulses, expected one", what, done_pulses - pulses_before));
    check_results(what, lanes);
  endtask

  // Scenario helpers
  function automatic lgn_acq_echo echo(lgn_code code, bit boc, int unsigned delay, real hz,
                                       real amplitude);
    lgn_acq_echo e;
    e = new();
    e.code = code.chips;
    e.boc = boc;
    e.delay = delay;
    e.freq = hz / 2.046e6;
    e.amplitude = amplitude;
    e.phase = rng.uniform();
    return e;
  endfunction

  function automatic lgn_acq_config lfsr_config(lgn_code code, int unsigned coh_len,
                                                int unsigned nc_count);
    lgn_acq_config c;
    c = new();
    c.code_len = code.chip_count;
    c.use_lfsr(code.lfsr);
    c.coh_len = coh_len;
    c.nc_count = nc_count;
    return c;
  endfunction

  function automatic int unsigned hz_word(real hz);
    return 32'(longint'($floor(hz / 2.046e6 * 4294967296.0 + 0.5)));
  endfunction

  `include "acq_tests.svh"

  initial begin
    string test;
    longint unsigned seed;
    if (!$value$plusargs("TEST=%s", test)) test = "acq_lanes";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    results = new();
    rng = new(seed * 64'h9E37_79B9_7F4A_7C15 + 11);
    source = new();
    cram = new();
    model = new();
    cfg = new();
    done_pulses = 0;
    answer_max = 0;
    req = '0;
    rst_n = 0;
    repeat (4) @(posedge clk);
    rst_n = 1;
    @(posedge clk);
    $display("running %s", test);
    run_test(test);
    repeat (20) @(posedge clk);
    $display("longest register answer: %0d cycles, code RAM reads %0d", answer_max, cram_reads);
    results.report();
    $finish;
  end
endmodule
