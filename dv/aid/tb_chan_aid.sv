// Unit testbench of the aiding and handover paths of lgn_chan_ctrl
`timescale 1ns / 1ps

module tb_chan_aid;

  import lgn_pkg::*;

  localparam int unsigned NumChannels = 64;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam logic [19:0] ChanBase = 20'h10000;
  localparam longint K = 801_820_193;

  logic clk = 1'b0;
  logic rst_n;
  reg_req_t req;
  reg_rsp_t rsp;
  chan_cfg_t [NumChannels-1:0] cfg;
  cfg_req_t cfg_req, cfg_req_q;
  cfg_rsp_t cfg_rsp;
  cfg_rsp_t [NumChannels/8-1:0] bank_rsp;
  logic cmd_valid;
  chan_cmd_t cmd;
  chan_status_t [NumChannels-1:0] status;
  logic [MaxBands-1:0][CarrFreqW-1:0] band_if;
  logic aid_valid;
  aid_req_t aid;
  logic aid_ready;
  logic aid_accept;
  logic aid_drop;
  logic jerk_valid;
  lgn_track_pkg::aid_jerk_t jerk;
  logic capture_valid;
  capture_t capture;
  chan_t sync_chan;
  sync_view_t sync_view;
  logic refused;

  always #1.3 clk = !clk;

  lgn_chan_ctrl #(
      .NumChannels(NumChannels)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .reg_req_i(req),
      .reg_rsp_o(rsp),
      .cfg_req_o(cfg_req),
      .cfg_rsp_i(cfg_rsp),
      .cmd_valid_o(cmd_valid),
      .cmd_o(cmd),
      .status_i(status),
      .band_if_i(band_if),
      .aid_valid_i(aid_valid),
      .aid_i(aid),
      .aid_ready_o(aid_ready),
      .aid_accept_o(aid_accept),
      .aid_drop_o(aid_drop),
      .aid_jerk_valid_o(jerk_valid),
      .aid_jerk_o(jerk),
      .capture_valid_i(capture_valid),
      .capture_i(capture),
      .sync_chan_o(sync_chan),
      .sync_view_i(sync_view),
      .handover_refused_o(refused)
  );

  `include "chan_cfg_stores.svh"

  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  // Bank model: commands land a few cycles later, a start runs a little after that
  chan_state_e bank_state[NumChannels];
  logic [3:0] bank_gen[NumChannels];
  longint run_due[NumChannels];
  typedef struct {
    longint due;
    chan_cmd_t cmd;
  } bank_event_t;
  bank_event_t bank_queue[$];
  int bank_delay = 4;

  // Captures asked for, answered by the test
  chan_cmd_t capture_cmds[$];
  chan_cmd_t seen_cmds[$];
  int jerks_seen = 0;
  lgn_track_pkg::aid_jerk_t seen_jerks[$];
  longint cmd_cycle[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumChannels; c++) begin
        bank_state[c] = ChanIdle;
        bank_gen[c] = '0;
        run_due[c] = -1;
      end
      bank_queue.delete();
    end else begin
      while (bank_queue.size() > 0 && bank_queue[0].due <= cycle) begin
        automatic chan_cmd_t e = bank_queue.pop_front().cmd;
        if (e.op == CmdStart) begin
          bank_state[e.chan] = ChanArmed;
          bank_gen[e.chan] = e.gen;
          run_due[e.chan] = cycle + $urandom_range(1, 20);
        end else if (e.op == CmdStop) begin
          bank_state[e.chan] = ChanIdle;
          bank_gen[e.chan] = e.gen;
          run_due[e.chan] = -1;
        end
      end
      for (int c = 0; c < NumChannels; c++) begin
        if (bank_state[c] == ChanArmed && run_due[c] >= 0 && run_due[c] <= cycle) begin
          bank_state[c] = ChanRunning;
        end
      end
      if (cmd_valid) begin
        seen_cmds.push_back(cmd);
        cmd_cycle.push_back(cycle);
        if (cmd.op == CmdCapture) capture_cmds.push_back(cmd);
        bank_queue.push_back('{due: cycle + bank_delay, cmd: cmd});
      end
      if (jerk_valid) seen_jerks.push_back(jerk);
    end
    for (int c = 0; c < NumChannels; c++) begin
      status[c] <= '0;
      status[c].state <= bank_state[c];
      status[c].gen <= bank_gen[c];
    end
  end

  // Tracking sync view, registered, for the channel named in the previous cycle
  sync_view_t view[NumChannels];
  always @(posedge clk) sync_view <= (32'(sync_chan) < NumChannels) ? view[sync_chan] : '0;

  // Register bus master
  task automatic access(input logic write, input int chan, input logic [7:0] offset,
                        input logic [31:0] wdata, output logic error, output logic [31:0] rdata);
    int wait_cycles = 0;
    @(posedge clk);
    req.valid <= 1'b1;
    req.write <= write;
    req.addr  <= ChanBase + 20'(chan * 256) + 20'(offset);
    req.wdata <= wdata;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 100) $fatal(1, "no answer from channel control");
    end while (!rsp.ready);
    error = rsp.error;
    rdata = rsp.rdata;
    req <= '0;
  endtask

  task automatic write_ok(int chan, logic [7:0] offset, logic [31:0] data);
    logic error;
    logic [31:0] rdata;
    access(1'b1, chan, offset, data, error, rdata);
    check(!error, $sformatf("write ch %0d offset %02h answered OK", chan, offset));
  endtask

  task automatic write_err(int chan, logic [7:0] offset, logic [31:0] data);
    logic error;
    logic [31:0] rdata;
    access(1'b1, chan, offset, data, error, rdata);
    check(error, $sformatf("write ch %0d offset %02h %08h answered SLVERR", chan, offset, data));
  endtask

  task automatic status_of(int chan, output logic [31:0] st);
    logic error;
    access(1'b0, chan, 8'hA0, '0, error, st);
    check(!error, "STATUS read answered OK");
  endtask

  // Channel setup from the register map
  typedef struct {
    band_e band;
    logic [1:0] data_source;
    logic [1:0] pilot_source;
    logic [10:0] data_sec_len;
    logic [10:0] pilot_sec_len;
    logic [31:0] data_start;
    logic [31:0] data_start2;
    logic [31:0] pilot_start;
    logic [31:0] pilot_start2;
    logic [47:0] code_freq;
    logic [3:0] gen;
  } chan_model_t;

  chan_model_t model[NumChannels];

  task automatic configure(int c, band_e band);
    model[c].band = band;
    model[c].data_source = 2'($urandom_range(0, 2));
    model[c].pilot_source = 2'($urandom_range(0, 2));
    model[c].data_sec_len = 11'($urandom_range(0, 1024));
    model[c].pilot_sec_len = 11'($urandom_range(0, 1024));
    if ($urandom_range(0, 3) == 0) model[c].data_sec_len = 11'($urandom_range(0, 1));
    model[c].data_start = $urandom();
    model[c].data_start2 = $urandom() & 32'h03FF_3FFF;
    model[c].pilot_start = $urandom();
    model[c].pilot_start2 = $urandom() & 32'h03FF_3FFF;
    model[c].code_freq = {$urandom(), $urandom()};
    write_ok(c, 8'h00, {11'd0, 5'd4, 3'd0, 5'd2, 6'd0, 2'(band)});
    write_ok(c, 8'h04, 32'd1023);
    write_ok(c, 8'h20, 32'(model[c].data_source));
    write_ok(c, 8'h40, 32'(model[c].pilot_source));
    write_ok(c, 8'h34, {5'd0, model[c].data_sec_len, 16'd0});
    write_ok(c, 8'h54, {5'd0, model[c].pilot_sec_len, 16'd0});
    write_ok(c, 8'h38, model[c].data_start);
    write_ok(c, 8'h3C, model[c].data_start2);
    write_ok(c, 8'h58, model[c].pilot_start);
    write_ok(c, 8'h5C, model[c].pilot_start2);
    write_ok(c, 8'h74, model[c].code_freq[31:0]);
    write_ok(c, 8'h78, 32'(model[c].code_freq[47:32]));
  endtask

  task automatic command(int c, logic [31:0] bits);
    write_ok(c, 8'h88, bits);
    if (bits[0] || bits[1]) model[c].gen = model[c].gen + 1'b1;
  endtask

  task automatic wait_state(int c, chan_state_e state);
    int n = 0;
    while (!(bank_state[c] == state && bank_gen[c] == model[c].gen)) begin
      @(posedge clk);
      if (++n > 1000) $fatal(1, "ch %0d never reached state %0d", c, state);
    end
    repeat (2) @(posedge clk);
  endtask

  // L1 to L5 scaling from the interface: (x K + 2^29) >>> 30, exact
  function automatic longint scale(longint x);
    logic signed [127:0] p = 128'(x) * 128'(K) + (128'(1) << 29);
    return longint'(p >>> 30);
  endfunction

  // Aiding records
  // Records of a burst keep the valid high, so that it is never driven twice in one step
  task automatic send_record(aid_req_t r, bit last = 1'b1);
    aid_valid <= 1'b1;
    aid <= r;
    do @(posedge clk); while (!aid_ready);
    if (last) aid_valid <= 1'b0;
  endtask

  function automatic aid_req_t random_record(int c);
    aid_req_t r;
    r.chan = 6'(c);
    r.terms.on = $urandom_range(0, 1);
    r.terms.freq = {$urandom(), $urandom()};
    r.terms.rate = $urandom();
    r.jerk = 16'($urandom());
    case ($urandom_range(0, 5))
      0: r.terms.freq = 40'h80_0000_0000;
      1: r.terms.freq = 40'h7F_FFFF_FFFF;
      2: r.terms.rate = 32'h8000_0000;
      3: r.terms.freq = -40'sd3;
      default: ;
    endcase
    return r;
  endfunction

  function automatic bit running(int c);
    return bank_state[c] == ChanRunning && bank_gen[c] == model[c].gen;
  endfunction

  int expect_accept = 0;
  int expect_drop = 0;
  int seen_accept = 0;
  int seen_drop = 0;
  always @(posedge clk) begin
    if (aid_accept) seen_accept++;
    if (aid_drop) seen_drop++;
  end

  task automatic expect_aid(aid_req_t r);
    // Decisions are made against a state that stays still during the record
    repeat (12) @(posedge clk);
    if (running(r.chan)) begin
      chan_cmd_t e = '0;
      e.op = CmdAid;
      e.chan = r.chan;
      e.gen = model[r.chan].gen;
      e.aid = r.terms;
      if (model[r.chan].band == BandL5) begin
        e.aid.freq = 40'(scale(longint'(r.terms.freq)));
        e.aid.rate = 32'(scale(longint'(r.terms.rate)));
      end
      expect_accept++;
      check(seen_cmds.size() == 1, $sformatf("record for ch %0d gave %0d commands",
                                             r.chan, seen_cmds.size()));
      if (seen_cmds.size() > 0) begin
        chan_cmd_t got = seen_cmds.pop_front();
        check(got == e, $sformatf("CmdAid %p, expected %p", got, e));
      end
      check(seen_jerks.size() == int'(r.terms.on), "jerk sent with ON records only");
      if (seen_jerks.size() > 0) begin
        lgn_track_pkg::aid_jerk_t j = seen_jerks.pop_front();
        check(j.chan == r.chan && j.jerk == r.jerk, "jerk channel and value");
      end
    end else begin
      expect_drop++;
      check(seen_cmds.size() == 0, $sformatf("record for idle ch %0d gave a command", r.chan));
      check(seen_jerks.size() == 0, "no jerk for a dropped record");
    end
    seen_cmds.delete();
    cmd_cycle.delete();
    seen_jerks.delete();
    check(seen_accept == expect_accept && seen_drop == expect_drop, $sformatf(
          "accepted %0d dropped %0d, expected %0d and %0d",
          seen_accept, seen_drop, expect_accept, expect_drop));
  endtask

  task automatic test_aid();
    for (int c = 0; c < 16; c++) configure(c, band_e'(c % 2));
    for (int n = 0; n < 600; n++) begin
      int c = $urandom_range(0, 17);
      if (n % 40 == 0) begin
        // Start or stop a few channels, then let them settle
        for (int k = 0; k < 4; k++) begin
          int s = $urandom_range(0, 15);
          command(s, $urandom_range(0, 1) ? 32'h1 : 32'h2);
        end
        repeat (40) @(posedge clk);
        seen_cmds.delete();
        cmd_cycle.delete();
      end
      send_record(random_record(c));
      expect_aid(aid);
    end
  endtask

  // Latency without register traffic, and records meeting a host command
  task automatic test_aid_timing();
    int first, last;
    configure(3, BandL1);
    command(3, 32'h1);
    wait_state(3, ChanRunning);
    seen_cmds.delete();
    cmd_cycle.delete();
    @(posedge clk);
    first = cycle;
    aid_valid <= 1'b1;
    aid <= random_record(3);
    @(posedge clk);
    aid_valid <= 1'b0;
    repeat (12) @(posedge clk);
    // Beat at the edge before the record is offered, CmdAid sampled seven edges later
    check(cmd_cycle.size() == 1 && cmd_cycle[0] - first == 8, $sformatf(
          "CmdAid sampled %0d edges after the record was offered, expected 8",
          cmd_cycle.size() ? cmd_cycle[0] - first : -1));
    seen_cmds.delete();
    cmd_cycle.delete();
    seen_jerks.delete();
    // Eight records back to back for one channel: in order, a sample period apart
    begin
      aid_req_t sent[$];
      for (int n = 0; n < 8; n++) begin
        sent.push_back(random_record(3));
        send_record(sent[n], n == 7);
      end
      repeat (80) @(posedge clk);
      check(seen_cmds.size() == 8, $sformatf("%0d commands for 8 records", seen_cmds.size()));
      for (int n = 0; n < seen_cmds.size(); n++) begin
        check(seen_cmds[n].aid == sent[n].terms, $sformatf("record %0d out of order", n));
        if (n > 0) begin
          check(cmd_cycle[n] - cmd_cycle[n-1] >= 8, $sformatf(
                "CmdAid %0d cycles after the previous one", cmd_cycle[n] - cmd_cycle[n-1]));
        end
      end
      check(cmd_cycle.size() == 8 && cmd_cycle[7] - cmd_cycle[0] <= 64, "eight records drained");
    end
    seen_cmds.delete();
    cmd_cycle.delete();
    seen_jerks.delete();
    // Back-to-back register accesses of other channels: a record waits at most for the
    // access in progress, so it is decided at most 7 + 8 edges after its beat
    begin
      bit traffic = 1;
      int worst = 0;
      fork
        while (traffic) begin
          logic error;
          logic [31:0] rdata;
          int c = $urandom_range(20, 30);
          logic [7:0] offset = $urandom_range(0, 1) ? 8'h00 : 8'(8'h60 + 4 * $urandom_range(0, 9));
          access($urandom_range(0, 1) && offset != 8'h00, c, offset, $urandom(), error, rdata);
        end
        begin
          for (int n = 0; n < 100; n++) begin
            int offered;
            seen_cmds.delete();
            cmd_cycle.delete();
            repeat ($urandom_range(0, 9)) @(posedge clk);
            offered = cycle;
            send_record(random_record(3));
            repeat (30) @(posedge clk);
            check(cmd_cycle.size() == 1, "record decided under register traffic");
            if (cmd_cycle.size() == 1 && cmd_cycle[0] - offered > worst) worst = cmd_cycle[0] - offered;
          end
          traffic = 0;
        end
      join
      $display("worst record latency under register traffic: %0d edges", worst - 1);
      check(worst - 1 <= 15, $sformatf("record decided %0d edges after its beat", worst - 1));
    end
    seen_cmds.delete();
    cmd_cycle.delete();
    seen_jerks.delete();
    // A record and a STOP of its channel together: the record goes first with the old
    // generation, or is dropped after the stop
    for (int n = 0; n < 60; n++) begin
      automatic aid_req_t r = random_record(3);
      logic [3:0] old_gen = model[3].gen;
      int drops = seen_drop;
      fork
        send_record(r);
        begin
          repeat ($urandom_range(0, 10)) @(posedge clk);
          command(3, 32'h2);
        end
      join
      repeat (20) @(posedge clk);
      if (seen_drop == drops) begin
        check(seen_cmds.size() == 2 && seen_cmds[0].op == CmdAid && seen_cmds[0].gen == old_gen &&
              seen_cmds[1].op == CmdStop, "record sent refusals_then the stop with the old generation");
      end else begin
        check(seen_cmds.size() == 1 && seen_cmds[0].op == CmdStop, "record dropped after the stop");
      end
      seen_cmds.delete();
      cmd_cycle.delete();
      seen_jerks.delete();
      command(3, 32'h1);
      wait_state(3, ChanRunning);
      seen_cmds.delete();
      cmd_cycle.delete();
    end
  endtask

  // Handover model from the interface
  function automatic chan_cmd_t handover_start(int t, int s, capture_t cap, sync_view_t v,
                                               logic [3:0] len, logic [7:0] skip,
                                               logic [31:0] offset);
    chan_cmd_t e = '0;
    longint diff, p;
    bit have = 1;
    int l = (len == 0) ? 1 : int'(len);
    e.op = CmdStart;
    e.chan = 6'(t);
    e.gen = model[t].gen + 1'b1;
    e.start_index = cap.index + 64'(offset);
    diff = longint'(cap.carr_freq) - longint'($signed(band_if[BandL1]));
    e.carr_freq = 48'(longint'($signed(band_if[BandL5])) + scale(diff));
    e.carr_rate = 32'(scale(longint'(cap.carr_rate)));
    e.code_freq = model[t].code_freq;
    e.chip = '0;
    e.code_frac = '0;
    e.data = '{state_a: model[t].data_start[15:0], state_b: model[t].data_start[31:16],
               count_a: model[t].data_start2[13:0], sec_index: model[t].data_start2[25:16]};
    e.pilot = '{state_a: model[t].pilot_start[15:0], state_b: model[t].pilot_start[31:16],
                count_a: model[t].pilot_start2[13:0], sec_index: model[t].pilot_start2[25:16]};
    e.track = '{
        band: BandL5,
        data_on: model[t].data_source != 2'd0,
        pilot_on: model[t].pilot_source != 2'd0,
        data_sec_len: model[t].data_sec_len,
        pilot_sec_len: model[t].pilot_sec_len
    };
    if (cap.pilot_sec_sync && v.sec_sync) p = cap.pilot_sec_index;
    else if (cap.data_sec_sync && v.sec_sync) p = cap.data_sec_index;
    else if (v.bit_sync && v.bit_period >= 2) begin
      // Signed throughout, so that an epoch count below the phase wraps upward
      p = (longint'(cap.epoch) - longint'(v.bit_phase)) % longint'(v.bit_period);
      if (p < 0) p += longint'(v.bit_period);
    end else have = 0;
    if (have) begin
      longint pl5 = p * l + skip;
      e.data.sec_index = (model[t].data_sec_len < 2) ? 0 : 10'(pl5 % model[t].data_sec_len);
      e.pilot.sec_index = (model[t].pilot_sec_len < 2) ? 0 : 10'(pl5 % model[t].pilot_sec_len);
    end
    return e;
  endfunction

  function automatic capture_t random_capture(int s);
    capture_t cap;
    cap.chan = 6'(s);
    cap.gen = model[s].gen;
    cap.running = 1'b1;
    cap.index = {$urandom(), $urandom()};
    cap.epoch = 16'($urandom_range(2, 65535));
    cap.carr_freq = {$urandom(), $urandom()};
    cap.carr_rate = $urandom();
    cap.data_sec_index = 10'($urandom());
    cap.data_sec_sync = $urandom_range(0, 3) == 0;
    cap.pilot_sec_index = 10'($urandom());
    cap.pilot_sec_sync = $urandom_range(0, 3) == 0;
    return cap;
  endfunction

  task automatic answer_capture(capture_t cap);
    @(posedge clk);
    capture_valid <= 1'b1;
    capture <= cap;
    @(posedge clk);
    capture_valid <= 1'b0;
    capture <= '0;
  endtask

  task automatic wait_capture_cmd(int s, output bit got);
    int n = 0;
    got = 0;
    while (capture_cmds.size() == 0 && n < 100) begin
      @(posedge clk);
      n++;
    end
    if (capture_cmds.size() > 0) begin
      automatic chan_cmd_t c = capture_cmds.pop_front();
      got = 1;
      check(c.chan == 6'(s) && c.gen == model[s].gen, $sformatf(
            "CmdCapture to ch %0d gen %0d, expected ch %0d gen %0d", c.chan, c.gen, s, model[s].gen));
    end
  endtask

  int refusals = 0;
  always @(posedge clk) if (refused) refusals++;

  task automatic program_handover(int t, int s, logic [3:0] len, logic [7:0] skip,
                                  logic [31:0] offset);
    write_ok(t, 8'h90, {8'd0, skip, 4'd0, len, 2'd0, 6'(s)});
    write_ok(t, 8'h94, offset);
  endtask

  task automatic test_handover();
    logic [31:0] st;
    band_if[BandL1] = {$urandom(), $urandom()};
    band_if[BandL5] = {$urandom(), $urandom()};
    for (int c = 0; c < 8; c++) configure(c, BandL1);
    for (int c = 8; c < 16; c++) configure(c, BandL5);
    for (int c = 0; c < 8; c++) command(c, 32'h1);
    for (int c = 0; c < 8; c++) wait_state(c, ChanRunning);
    for (int n = 0; n < 200; n++) begin
      int s = $urandom_range(0, 7);
      int t = $urandom_range(8, 15);
      logic [3:0] len = 4'($urandom_range(0, 4));
      logic [7:0] skip = 8'($urandom());
      logic [31:0] offset = $urandom();
      capture_t cap = random_capture(s);
      sync_view_t v;
      chan_cmd_t e;
      bit got;
      longint first;
      int refused_before = refusals;
      v.tracking = $urandom_range(0, 7) != 0;
      v.sec_sync = $urandom_range(0, 1);
      v.bit_sync = $urandom_range(0, 1);
      v.bit_period = 5'($urandom_range(0, 31));
      v.bit_phase = 5'($urandom_range(0, v.bit_period == 0 ? 0 : v.bit_period - 1));
      // First: a secondary search after its first slip, flag set but no declared sync
      if (n == 0) begin
        v = '{tracking: 1'b1, default: '0};
        cap.pilot_sec_sync = 1'b1;
        cap.data_sec_sync = 1'b1;
      end
      view[s] = v;
      program_handover(t, s, len, skip, offset);
      seen_cmds.delete();
      cmd_cycle.delete();
      command(t, 32'h4);
      wait_capture_cmd(s, got);
      check(got, "handover sent a capture");
      status_of(t, st);
      check(st[11] && !st[9], $sformatf("STATUS %08h in flight", st));
      // Another handover while this one is in flight
      write_err($urandom_range(8, 15), 8'h88, 32'h4);
      repeat ($urandom_range(0, 200)) @(posedge clk);
      if (v.tracking && $urandom_range(0, 5) == 0) begin
        // An epoch count of 0 or 1 is captured again
        automatic capture_t early = cap;
        early.epoch = 16'($urandom_range(0, 1));
        answer_capture(early);
        wait_capture_cmd(s, got);
        check(got, "a capture at epoch 0 or 1 is asked for again");
      end
      seen_cmds.delete();
      cmd_cycle.delete();
      e = handover_start(t, s, cap, v, len, skip, offset);
      answer_capture(cap);
      first = cycle;
      repeat (100) @(posedge clk);
      if (!v.tracking) begin
        // A source that is running but not tracking is refused at the capture
        check(seen_cmds.size() == 0, "no start from a source that is not tracking");
        check(refusals == refused_before + 1, "source not tracking refused");
        status_of(t, st);
        check(!st[11] && st[9], $sformatf("STATUS %08h after the refusal", st));
        continue;
      end
      check(seen_cmds.size() == 1, $sformatf("handover gave %0d commands", seen_cmds.size()));
      if (seen_cmds.size() > 0) begin
        check(seen_cmds[0] == e, $sformatf("handover start %p, expected %p", seen_cmds[0], e));
        if (n == 0) begin
          check(seen_cmds[0].data.sec_index == model[t].data_start2[25:16] &&
                seen_cmds[0].pilot.sec_index == model[t].pilot_start2[25:16],
                "slip-marked flags without declared sync leave the target's own indices");
        end
        check(cmd_cycle[0] - first <= 96, $sformatf("start %0d cycles after the capture",
                                                   cmd_cycle[0] - first));
      end
      model[t].gen = e.gen;
      check(refusals == refused_before, "handover not refused");
      status_of(t, st);
      check(!st[11] && !st[9] && st[7:4] == e.gen, $sformatf("STATUS %08h after the start", st));
      seen_cmds.delete();
      cmd_cycle.delete();
      // The new generation takes configuration writes only after the bank has it
      wait_state(t, ChanRunning);
      command(t, 32'h2);
      wait_state(t, ChanIdle);
    end
  endtask

  // Handovers whose first capture falls at the wrap of the source's 16-bit epoch field.
  // Tracking counts a wrap when the dump of epoch 0 arrives, so the view below keeps the
  // old wrap count at epochs 0 and 1, the latest the interface allows.
  localparam int unsigned WrapPb = 20;
  localparam int unsigned WrapOffset = 65536 % WrapPb;
  localparam longint EpochSamples = 48_000;

  function automatic int wrap_view_phase(int bp, int wraps_seen);
    int phase = (bp - wraps_seen * int'(WrapOffset)) % int'(WrapPb);
    return (phase < 0) ? phase + int'(WrapPb) : phase;
  endfunction

  task automatic test_handover_wrap();
    int s = 2;
    int t = 9;
    logic [31:0] st;
    bit got;
    band_if[BandL1] = {$urandom(), $urandom()};
    band_if[BandL5] = {$urandom(), $urandom()};
    configure(s, BandL1);
    configure(t, BandL5);
    command(s, 32'h1);
    wait_state(s, ChanRunning);
    // Bit sync of a GPS C/A source first, then secondary sync of a Galileo E1 source
    for (int mode = 0; mode < 2; mode++) begin
      for (int first = 0; first < 5; first++) begin
        int wraps = $urandom_range(1, 9);
        int bp = $urandom_range(0, WrapPb - 1);
        int sec_len = 25;
        int sec_at_zero = $urandom_range(0, sec_len - 1);
        logic [3:0] len = (mode == 0) ? 4'd1 : 4'd4;
        logic [7:0] skip = 8'($urandom_range(0, 3));
        logic [31:0] offset = 32'($urandom_range(40_000, 50_000));
        logic [63:0] base = {$urandom(), $urandom()};
        logic [47:0] freq = {$urandom(), $urandom()};
        logic [31:0] rate = $urandom();
        longint count0 = longint'(wraps) * 65536 + longint'(first) - 2;
        longint count = count0;
        int captures = 0;
        capture_t cap;
        sync_view_t v;
        chan_cmd_t e;
        longint first_cycle;
        int data_len = (mode == 0) ? 10 : 20;
        int pilot_len = (mode == 0) ? 20 : 100;

        // Target with the L5 secondary lengths of the source's system
        write_ok(t, 8'h34, {5'd0, 11'(data_len), 16'd0});
        write_ok(t, 8'h54, {5'd0, 11'(pilot_len), 16'd0});
        model[t].data_sec_len = 11'(data_len);
        model[t].pilot_sec_len = 11'(pilot_len);
        program_handover(t, s, len, skip, offset);
        seen_cmds.delete();
        cmd_cycle.delete();
        capture_cmds.delete();
        command(t, 32'h4);

        // Answer every capture with the source's next epoch until one is used
        forever begin
          logic [15:0] field = 16'(count % 65536);
          int wraps_seen = int'(count / 65536) - ((field < 2) ? 1 : 0);
          wait_capture_cmd(s, got);
          check(got, $sformatf("capture %0d asked for at epoch field %0d", captures, field));
          if (!got) break;
          foreach (seen_cmds[i]) begin
            check(seen_cmds[i].op == CmdCapture, "no start before a capture with field 2 or more");
          end
          captures++;
          cap = '0;
          cap.chan = 6'(s);
          cap.gen = model[s].gen;
          cap.running = 1'b1;
          cap.index = base + 64'((count - count0) * EpochSamples);
          cap.epoch = field;
          cap.carr_freq = freq;
          cap.carr_rate = rate;
          cap.pilot_sec_index = 10'((sec_at_zero + count) % sec_len);
          cap.pilot_sec_sync = (mode == 1);
          v = '0;
          v.tracking = 1'b1;
          v.sec_sync = (mode == 1);
          v.bit_sync = (mode == 0);
          v.bit_period = 5'(WrapPb);
          v.bit_phase = 5'(wrap_view_phase(bp, wraps_seen));
          view[s] = v;
          if (field >= 2) seen_cmds.delete();
          cmd_cycle.delete();
          answer_capture(cap);
          first_cycle = cycle;
          if (field >= 2) break;
          count++;
        end
        check(captures == ((first == 2) ? 3 : (first == 3) ? 2 : 1), $sformatf(
              "first epoch field %0d: %0d captures", 16'(count0 % 65536), captures));

        // Expected start from the interface, and the phase it must carry over
        e = handover_start(t, s, cap, v, len, skip, offset);
        begin
          longint p = (mode == 0) ? (count - longint'(bp)) % longint'(WrapPb) :
              (longint'(sec_at_zero) + count) % longint'(sec_len);
          longint pl5 = p * longint'((len == 0) ? 1 : len) + skip;
          check(e.data.sec_index == 10'(pl5 % data_len) && e.pilot.sec_index == 10'(pl5 % pilot_len),
                $sformatf("model indices %0d %0d at epoch %0d, source phase %0d", e.data.sec_index,
                          e.pilot.sec_index, cap.epoch, p));
        end
        check(e.start_index == base + 64'((count - count0) * EpochSamples) + 64'(offset),
              "model start sample at the used capture");
        repeat (100) @(posedge clk);
        check(seen_cmds.size() == 1, $sformatf("handover at the wrap gave %0d commands",
                                             seen_cmds.size()));
        if (seen_cmds.size() > 0) begin
          check(seen_cmds[0] == e, $sformatf("mode %0d first epoch field %0d: start %p, expected %p",
                                             mode, 16'(count0 % 65536), seen_cmds[0], e));
          check(cmd_cycle[0] - first_cycle <= 96, "start within 96 cycles of the used capture");
        end
        model[t].gen = e.gen;
        status_of(t, st);
        check(!st[11] && !st[9] && st[7:4] == e.gen, $sformatf("STATUS %08h after the start", st));
        seen_cmds.delete();
        cmd_cycle.delete();
        wait_state(t, ChanRunning);
        command(t, 32'h2);
        wait_state(t, ChanIdle);
      end
    end
  endtask

  task automatic test_handover_refused();
    logic [31:0] st;
    bit got;
    int refusals_then;
    for (int c = 0; c < 4; c++) configure(c, BandL1);
    for (int c = 4; c < 8; c++) configure(c, BandL5);
    command(0, 32'h1);
    command(4, 32'h1);
    wait_state(0, ChanRunning);
    wait_state(4, ChanRunning);
    seen_cmds.delete();
    // SLVERR: target not configured, bit 2 with others
    write_err(20, 8'h88, 32'h4);
    write_err(5, 8'h88, 32'h5);
    write_err(5, 8'h88, 32'h6);
    write_err(5, 8'h88, 32'h104);
    check(seen_cmds.size() == 0, "refused writes give no command");
    // Refusals: idle source, L5 source, L1 target
    for (int k = 0; k < 3; k++) begin
      int s = (k == 0) ? 1 : (k == 1) ? 4 : 0;
      int t = (k == 2) ? 2 : 5;
      refusals_then = refusals;
      program_handover(t, s, 4'd1, 8'd0, 32'd100);
      command(t, 32'h4);
      repeat (10) @(posedge clk);
      check(refusals == refusals_then + 1, $sformatf("case %0d refused once", k));
      check(capture_cmds.size() == 0 && seen_cmds.size() == 0, "refused handover sends nothing");
      status_of(t, st);
      check(st[9] && !st[11], $sformatf("case %0d STATUS %08h refused", k, st));
      // The next accepted handover write clears the bit
    end
    // Capture answered as not running
    refusals_then = refusals;
    program_handover(5, 0, 4'd1, 8'd0, 32'd100);
    command(5, 32'h4);
    status_of(5, st);
    check(!st[9], "refused bit cleared by the next handover write");
    wait_capture_cmd(0, got);
    begin
      automatic capture_t cap = random_capture(0);
      cap.running = 1'b0;
      answer_capture(cap);
    end
    repeat (10) @(posedge clk);
    check(refusals == refusals_then + 1 && seen_cmds.size() == 1, "capture not running refuses");
    seen_cmds.delete();
    // A STOP of the source while waiting refuses after the bank answers
    refusals_then = refusals;
    command(5, 32'h4);
    wait_capture_cmd(0, got);
    command(0, 32'h2);
    repeat (5) @(posedge clk);
    check(refusals == refusals_then, "refusal waits for the capture answer");
    write_err(6, 8'h88, 32'h4);
    begin
      automatic capture_t cap = random_capture(0);
      cap.running = 1'b0;
      answer_capture(cap);
    end
    repeat (10) @(posedge clk);
    check(refusals == refusals_then + 1, "source stop refuses");
    status_of(5, st);
    check(st[9] && !st[11], $sformatf("STATUS %08h after source stop", st));
    seen_cmds.delete();
    capture_cmds.delete();
    // A START of the target cancels without a refusal
    command(0, 32'h1);
    wait_state(0, ChanRunning);
    seen_cmds.delete();
    refusals_then = refusals;
    command(5, 32'h4);
    wait_capture_cmd(0, got);
    command(5, 32'h1);
    begin
      automatic capture_t cap = random_capture(0);
      answer_capture(cap);
    end
    repeat (120) @(posedge clk);
    check(refusals == refusals_then, "target start cancels without a refusal");
    check(seen_cmds.size() == 2 && seen_cmds[1].op == CmdStart && seen_cmds[1].gen == model[5].gen,
          "only the host start reaches the target");
    status_of(5, st);
    check(!st[9] && !st[11], $sformatf("STATUS %08h after cancel", st));
    seen_cmds.delete();
  endtask

  // Host commands that meet a handover in flight, at random points of it
  task automatic test_handover_cancel();
    logic [31:0] st;
    bit got;
    for (int c = 0; c < 4; c++) configure(c, BandL1);
    for (int c = 8; c < 12; c++) configure(c, BandL5);
    for (int c = 0; c < 4; c++) command(c, 32'h1);
    for (int c = 0; c < 4; c++) wait_state(c, ChanRunning);
    for (int c = 0; c < 4; c++) view[c] = '{tracking: 1'b1, default: '0};
    for (int n = 0; n < 200; n++) begin
      int s = $urandom_range(0, 3);
      int t = $urandom_range(8, 11);
      int kind = $urandom_range(0, 3);
      bit early = $urandom_range(0, 1);
      int refusals_then = refusals;
      capture_t cap = random_capture(s);
      int handover_at, host_at;
      seen_cmds.delete();
      cmd_cycle.delete();
      capture_cmds.delete();
      program_handover(t, s, 4'd1, 8'd0, 32'd1000);
      write_ok(t, 8'h88, 32'h4);
      wait_capture_cmd(s, got);
      check(got, "handover sent a capture");
      if (!early) begin
        answer_capture(cap);
        repeat ($urandom_range(0, 40)) @(posedge clk);
      end
      // 0: START of the target, 1: STOP of the target, 2: STOP of the source, 3: START
      // of the source
      case (kind)
        0: command(t, 32'h1);
        1: command(t, 32'h2);
        2: command(s, 32'h2);
        default: command(s, 32'h1);
      endcase
      if (early) begin
        repeat ($urandom_range(0, 20)) @(posedge clk);
        status_of(t, st);
        check(st[11], $sformatf("STATUS %08h: busy until the capture is answered", st));
        write_err(t, 8'h88, 32'h4);
        // A bank answers a stopped or restarted source as not running
        if (kind >= 2) cap.running = 1'b0;
        answer_capture(cap);
      end
      repeat (120) @(posedge clk);
      handover_at = -1;
      host_at = -1;
      foreach (seen_cmds[i]) begin
        if (seen_cmds[i].op == CmdStart && seen_cmds[i].chan == 6'(t) &&
            seen_cmds[i].carr_freq == handover_start(t, s, cap, view[s], 4'd1, 8'd0, 32'd1000).carr_freq &&
            seen_cmds[i].start_index == cap.index + 64'd1000) begin
          handover_at = i;
        end
        if (seen_cmds[i].op inside {CmdStart, CmdStop} && seen_cmds[i].chan == 6'((kind >= 2) ? s : t)
            && i != handover_at) begin
          host_at = i;
        end
      end
      check(host_at >= 0, "host command issued");
      if (early) check(handover_at < 0, "no handover start after a cancel before the capture");
      if (handover_at >= 0) begin
        check(handover_at < host_at, "a handover start comes before the command that cancels");
        check(refusals == refusals_then, "a completed handover is not refused");
      end else begin
        check(refusals == refusals_then + int'(kind >= 2), $sformatf(
              "kind %0d %s: %0d refusals", kind, early ? "early" : "late", refusals - refusals_then));
      end
      status_of(t, st);
      check(!st[11] && st[9] == (handover_at < 0 && kind >= 2), $sformatf(
            "kind %0d: STATUS %08h after the handover", kind, st));
      // Bring the channels back to their states
      foreach (seen_cmds[i]) begin
        if (seen_cmds[i].op == CmdStart || seen_cmds[i].op == CmdStop) begin
          model[seen_cmds[i].chan].gen = seen_cmds[i].gen;
        end
      end
      if (kind >= 2) begin
        command(s, 32'h1);
        wait_state(s, ChanRunning);
      end
      command(t, 32'h2);
      wait_state(t, ChanIdle);
    end
  endtask

  initial begin
    string name;
    rst_n = 1'b0;
    req = '0;
    aid_valid = 1'b0;
    aid = '0;
    capture_valid = 1'b0;
    capture = '0;
    band_if = '0;
    for (int c = 0; c < NumChannels; c++) begin
      model[c] = '{band: BandL1, default: '0};
      view[c] = '0;
    end
    if (!$value$plusargs("TEST=%s", name)) name = "aid";
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    case (name)
      "aid": test_aid();
      "aid_timing": test_aid_timing();
      "handover": test_handover();
      "handover_refused": test_handover_refused();
      "handover_cancel": test_handover_cancel();
      "handover_wrap": test_handover_wrap();
      default: $fatal(1, "unknown test %s", name);
    endcase
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
