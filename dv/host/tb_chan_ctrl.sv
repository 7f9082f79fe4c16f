// Unit testbench of lgn_chan_ctrl: register bus master, bank status model, the banks'
// configuration stores and command checker
`timescale 1ns / 1ps

module tb_chan_ctrl;

  import lgn_pkg::*;

  localparam int unsigned NumChannels = 64;
  localparam int unsigned WatchdogCycles = 300_000;
  localparam logic [19:0] ChanBase = 20'h10000;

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
      .band_if_i('0),
      .aid_valid_i(1'b0),
      .aid_i('0),
      .aid_ready_o(),
      .aid_accept_o(),
      .aid_drop_o(),
      .aid_jerk_valid_o(),
      .aid_jerk_o(),
      .capture_valid_i(1'b0),
      .capture_i('0),
      .sync_chan_o(),
      .sync_view_i('0),
      .handover_refused_o()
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

  // Register model from the specification: writable bits of every register
  function automatic logic [31:0] reg_mask(logic [7:0] offset);
    case (offset)
      8'h00: return 32'h001F_1F13;
      8'h04: return 32'h0000_3FFF;
      8'h08: return 32'h00FF_FFFF;
      8'h20, 8'h40: return 32'h1F1F_0013;
      8'h24, 8'h44, 8'h28, 8'h48, 8'h38, 8'h58: return 32'hFFFF_FFFF;
      8'h2C, 8'h4C, 8'h30, 8'h50: return 32'h0000_3FFF;
      8'h34, 8'h54: return 32'h07FF_3FFF;
      8'h3C, 8'h5C: return 32'h03FF_3FFF;
      8'h60, 8'h64, 8'h68, 8'h70, 8'h74, 8'h80: return 32'hFFFF_FFFF;
      8'h6C, 8'h78, 8'h84: return 32'h0000_FFFF;
      8'h7C: return 32'h0000_3FFF;
      8'h8C: return 32'h03FF_03FF;
      8'h90: return 32'h00FF_0F3F;
      8'h94: return 32'hFFFF_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit is_rw(logic [7:0] offset);
    return reg_mask(offset) != 0;
  endfunction

  function automatic bit is_config(logic [7:0] offset);
    return offset < 8'h60;
  endfunction

  function automatic bit is_status(logic [7:0] offset);
    return offset >= 8'hA0 && offset <= 8'hBC && offset[1:0] == 2'b00;
  endfunction

  logic [31:0] model_reg[NumChannels] [64];
  logic [ 3:0] model_gen[NumChannels];

  // Bank status model: commands land after a random delay, in order per channel
  typedef struct {
    longint due;
    chan_op_e op;
    logic [3:0] gen;
  } bank_event_t;

  bank_event_t bank_queue[NumChannels][$];
  longint bank_last_due[NumChannels];
  int unsigned tick[NumChannels];
  chan_state_e bank_state[NumChannels];
  logic [3:0] bank_gen[NumChannels];
  longint run_due[NumChannels];
  int min_bank_delay = 2;
  int max_bank_delay = 12;

  // Every field of a channel's status follows from its sample count k
  function automatic chan_status_t status_at(int c, int unsigned k);
    chan_status_t s;
    s.state = bank_state[c];
    s.gen = bank_gen[c];
    s.start_late = k[0];
    s.aid_on = k[1];
    s.epoch = k[15:0];
    s.chip = 14'((k * 7) % 16384);
    s.code_frac = 48'(k) * 48'h1_0001_0001;
    s.carr_cycles = 32'(k * 5);
    s.carr_phase = {32'(k * 3), 16'h1234};
    s.carr_freq = -48'(k);
    s.code_freq = 48'(k) << 4;
    s.data_sec_index = 10'(k % 1000);
    s.pilot_sec_index = 10'((k * 3) % 1024);
    return s;
  endfunction

  logic [2:0] slot = '0;
  always @(posedge clk) begin
    slot <= slot + 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      if (!rst_n) begin
        bank_queue[c].delete();
        bank_state[c] = ChanIdle;
        bank_gen[c] = '0;
        run_due[c] = -1;
      end else begin
        if (bank_queue[c].size() > 0 && bank_queue[c][0].due <= cycle) begin
          automatic bank_event_t e = bank_queue[c].pop_front();
          if (e.op == CmdStart) begin
            bank_state[c] = ChanArmed;
            bank_gen[c] = e.gen;
            run_due[c] = cycle + $urandom_range(1, 40);
          end else if (e.op == CmdStop) begin
            bank_state[c] = ChanIdle;
            bank_gen[c] = e.gen;
            run_due[c] = -1;
          end
        end
        if (bank_state[c] == ChanArmed && run_due[c] >= 0 && run_due[c] <= cycle) begin
          bank_state[c] = ChanRunning;
        end
        if (slot == 3'(c % 8)) tick[c]++;
      end
      status[c] <= status_at(c, tick[c]);
    end
  end

  // Command monitor
  chan_cmd_t seen_cmds[$];
  always @(posedge clk) begin
    if (rst_n && cmd_valid) begin
      seen_cmds.push_back(cmd);
      if (cmd.op != CmdSecCorrect) begin
        automatic longint due = cycle + $urandom_range(min_bank_delay, max_bank_delay);
        if (due <= bank_last_due[cmd.chan]) due = bank_last_due[cmd.chan] + 1;
        bank_last_due[cmd.chan] = due;
        bank_queue[cmd.chan].push_back('{due: due, op: cmd.op, gen: cmd.gen});
      end
    end
  end

  // Register bus master
  task automatic access (input logic write, input int chan, input logic [7:0] offset,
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
    req.valid <= 1'b0;
    req.write <= $urandom_range(0, 1);
    req.addr  <= $urandom();
    req.wdata <= $urandom();
    repeat ($urandom_range(0, 2)) @(posedge clk);
  endtask

  // Spacings must satisfy 1 <= d <= D <= 16
  function automatic bit spacings_in_range(logic [4:0] early, logic [4:0] very_early);
    return early >= 5'd1 && early <= very_early && very_early <= 5'd16;
  endfunction

  // Band values 2 and 3, code source 3, spacings out of range and code
  // lengths below 8 are refused
  function automatic bit reserved_value(logic [7:0] offset, logic [31:0] data);
    if (offset == 8'h00) return data[1] || !spacings_in_range(data[12:8], data[20:16]);
    if (offset == 8'h04) return data[13:0] < 14'd8;
    if (offset == 8'h20 || offset == 8'h40) return data[1:0] == 2'd3;
    return 1'b0;
  endfunction

  task automatic write_reg(int chan, logic [7:0] offset, logic [31:0] data, bit expect_error);
    logic error;
    logic [31:0] rdata;
    expect_error = expect_error || reserved_value(offset, data);
    access (1'b1, chan, offset, data, error, rdata);
    check(error == expect_error, $sformatf(
          "write ch %0d offset %02h error %0d, expected %0d", chan, offset, error, expect_error));
    if (!error && is_rw(offset)) model_reg[chan][offset[7:2]] = data & reg_mask(offset);
  endtask

  task automatic read_reg(int chan, logic [7:0] offset);
    logic error;
    logic [31:0] rdata;
    bit expect_error = !(is_rw(offset) || offset == 8'h88 || is_status(offset));
    access (1'b0, chan, offset, '0, error, rdata);
    check(error == expect_error, $sformatf("read ch %0d offset %02h error %0d", chan, offset, error
          ));
    if (is_rw(offset)) begin
      check(rdata == model_reg[chan][offset[7:2]], $sformatf(
            "read ch %0d offset %02h data %08h, expected %08h",
            chan,
            offset,
            rdata,
            model_reg[chan][offset[7:2]]
            ));
    end else if (expect_error || offset == 8'h88) begin
      check(rdata == 0, $sformatf(
            "read ch %0d offset %02h data %08h, expected 0", chan, offset, rdata));
    end
  endtask

  function automatic bit channel_idle(int c);
    return bank_state[c] == ChanIdle && bank_queue[c].size() == 0;
  endfunction

  // Configuration outputs against the register model
  task automatic check_cfg(int c);
    chan_cfg_t x;
    logic [31:0] r[64];
    // A checked write reaches the bank two cycles after its answer
    repeat (3) @(posedge clk);
    x = cfg[c];
    for (int i = 0; i < 64; i++) r[i] = model_reg[c][i];
    check(
        x.band == r[0][1:0] && x.dump_record_en == r[0][4] && x.early_spacing == r[0][12:8] &&
              x.very_early_spacing == r[0][20:16],
        $sformatf("bank CFG ch %0d", c));
    check(x.code_len == r[1][13:0] && x.code_ratio == r[2][23:0], $sformatf(
          "bank CODE_LEN/RATIO ch %0d", c));
    for (int comp = 0; comp < 2; comp++) begin
      comp_cfg_t y = comp ? x.pilot : x.data;
      int b = comp ? 16 : 8;
      check(
          y.src == r[b][1:0] && y.boc == r[b][4] && y.lfsr.stages_a == r[b][20:16] &&
                y.lfsr.stages_b == r[b][28:24],
          $sformatf("bank COMP_CFG ch %0d comp %0d", c, comp));
      check({y.lfsr.taps_b, y.lfsr.taps_a} == r[b+1] && {y.lfsr.init_b, y.lfsr.init_a} == r[b+2],
            $sformatf("bank taps/init ch %0d comp %0d", c, comp));
      check(
          y.lfsr.short_len_a == r[b+3][13:0] && y.mem_base == r[b+4][13:0] &&
                y.sec_base == r[b+5][13:0] && y.sec_len == r[b+5][26:16],
          $sformatf("bank short/mem/sec ch %0d comp %0d", c, comp));
    end
  endtask

  // Expected commands of one COMMAND write
  chan_cmd_t expect_cmds[$];

  function automatic comp_start_t comp_start_of(int c, int comp);
    comp_start_t s;
    int b = comp ? 16 : 8;
    s.state_a   = model_reg[c][b+6][15:0];
    s.state_b   = model_reg[c][b+6][31:16];
    s.count_a   = model_reg[c][b+7][13:0];
    s.sec_index = model_reg[c][b+7][25:16];
    return s;
  endfunction

  // A start needs CFG and CODE_LEN written with values in range
  function automatic bit startable(int c);
    return spacings_in_range(model_reg[c][0][12:8], model_reg[c][0][20:16]) &&
        model_reg[c][1][13:0] >= 14'd8;
  endfunction

  int refused_starts = 0;
  bit last_refused = 0;

  task automatic command(int c, logic [31:0] bits);
    chan_cmd_t e;
    logic error;
    logic [31:0] rdata;
    bit refuse;
    expect_cmds.delete();
    refuse = bits[0] && !startable(c);
    last_refused = refuse;
    if (refuse) begin
      access (1'b1, c, 8'h88, bits, error, rdata);
      check(error, $sformatf("ch %0d START without a valid CFG and CODE_LEN answered OK", c));
      @(negedge clk);
      check(seen_cmds.size() == 0, $sformatf("ch %0d refused START gave a command", c));
      seen_cmds.delete();
      refused_starts++;
      return;
    end
    if (bits[0] || bits[1]) begin
      model_gen[c] = model_gen[c] + 1'b1;
      e = '0;
      e.op = bits[0] ? CmdStart : CmdStop;
      e.chan = 6'(c);
      e.gen = model_gen[c];
      e.start_index = {model_reg[c][8'h64>>2], model_reg[c][8'h60>>2]};
      e.carr_freq = {model_reg[c][8'h6C>>2][15:0], model_reg[c][8'h68>>2]};
      e.carr_rate = model_reg[c][8'h70>>2];
      e.code_freq = {model_reg[c][8'h78>>2][15:0], model_reg[c][8'h74>>2]};
      e.chip = model_reg[c][8'h7C>>2][13:0];
      e.code_frac = {model_reg[c][8'h84>>2][15:0], model_reg[c][8'h80>>2]};
      e.data = comp_start_of(c, 0);
      e.pilot = comp_start_of(c, 1);
      if (bits[0]) begin
        e.track.band = band_e'(model_reg[c][0][1:0]);
        e.track.data_on = model_reg[c][8'h20>>2][1:0] != 2'd0;
        e.track.pilot_on = model_reg[c][8'h40>>2][1:0] != 2'd0;
        e.track.data_sec_len = model_reg[c][8'h34>>2][26:16];
        e.track.pilot_sec_len = model_reg[c][8'h54>>2][26:16];
      end
      expect_cmds.push_back(e);
    end
    if (bits[8] || bits[9]) begin
      e = '0;
      e.op = CmdSecCorrect;
      e.chan = 6'(c);
      e.gen = model_gen[c];
      e.data_corr.amount = model_reg[c][8'h8C>>2][9:0];
      e.data_corr.valid = bits[8];
      e.pilot_corr.amount = model_reg[c][8'h8C>>2][25:16];
      e.pilot_corr.valid = bits[9];
      expect_cmds.push_back(e);
    end
    access (1'b1, c, 8'h88, bits, error, rdata);
    check(!error, "COMMAND write answered OK");
    // The monitor samples the same edge as the answer
    @(negedge clk);
    check(seen_cmds.size() == expect_cmds.size(), $sformatf(
          "ch %0d COMMAND %08h gave %0d commands, expected %0d",
          c,
          bits,
          seen_cmds.size(),
          expect_cmds.size()
          ));
    while (seen_cmds.size() > 0 && expect_cmds.size() > 0) begin
      chan_cmd_t got = seen_cmds.pop_front();
      chan_cmd_t exp = expect_cmds.pop_front();
      if (exp.op != CmdStop) begin
        check(got == exp, $sformatf("ch %0d command %p, expected %p", c, got, exp));
      end else begin
        check(got.op == exp.op && got.chan == exp.chan && got.gen == exp.gen, $sformatf(
              "ch %0d stop %p, expected gen %0d", c, got, exp.gen));
      end
    end
    seen_cmds.delete();
  endtask

  function automatic logic [7:0] random_offset();
    case ($urandom_range(
        0, 3
    ))
      0: return 8'($urandom_range(0, 63) * 4);
      1: return 8'($urandom_range(0, 255));
      default: begin
        logic [7:0] rw[] = '{
            8'h00,
            8'h04,
            8'h08,
            8'h20,
            8'h24,
            8'h28,
            8'h2C,
            8'h30,
            8'h34,
            8'h38,
            8'h3C,
            8'h40,
            8'h44,
            8'h48,
            8'h4C,
            8'h50,
            8'h54,
            8'h58,
            8'h5C,
            8'h60,
            8'h64,
            8'h68,
            8'h6C,
            8'h70,
            8'h74,
            8'h78,
            8'h7C,
            8'h80,
            8'h84,
            8'h8C
        };
        return rw[$urandom_range(0, rw.size()-1)];
      end
    endcase
  endfunction

  // Valid CFG and CODE_LEN on every channel but each ninth, which keeps its reset values
  task automatic configure_channels();
    for (int c = 0; c < NumChannels; c++) begin
      if (c % 9 == 4) continue;
      write_reg(c, 8'h00, {11'd0, 5'($urandom_range(8, 16)), 3'd0, 5'($urandom_range(1, 8)), 3'd0,
                           1'($urandom_range(0, 1)), 3'd0, 1'($urandom_range(0, 1))}, 1'b0);
      write_reg(c, 8'h04, 32'($urandom_range(8, 16383)), 1'b0);
      write_reg(c, 8'h34, $urandom(), 1'b0);
      write_reg(c, 8'h54, $urandom(), 1'b0);
    end
  endtask

  // Starts of channels whose CFG or CODE_LEN holds its reset value or was never written
  // validly are refused and leave the generation alone
  task automatic test_start_refused();
    for (int c = 0; c < 16; c++) begin
      int n = c % 4;
      // 0: nothing written, 1: CFG only, 2: CODE_LEN only, 3: both
      if (n == 1 || n == 3) write_reg(c, 8'h00, 32'h0008_0400, 1'b0);
      if (n == 2 || n == 3) write_reg(c, 8'h04, 32'd1023, 1'b0);
      // Refused values leave the reset values in place
      write_reg(c, 8'h00, 32'h0000_0000, 1'b1);
      write_reg(c, 8'h04, 32'd7, 1'b1);
      command(c, 32'h1);
      command(c, 32'h3);
      command(c, 32'h301);
      // A stop needs no configuration
      command(c, 32'h2);
      command(c, 32'h1);
    end
    check(refused_starts == 12 * 4, $sformatf("%0d starts refused, expected 48", refused_starts));
  endtask

  // Tests
  task automatic test_regs();
    for (int n = 0; n < 3000; n++) begin
      int c = $urandom_range(0, NumChannels - 1);
      logic [7:0] offset = random_offset();
      if (offset == 8'h88) continue;
      if ($urandom_range(0, 1)) begin
        bit ok = is_rw(offset) && offset[1:0] == 0;
        write_reg(c, offset, $urandom(), !ok);
      end else begin
        read_reg(c, offset);
      end
      if (n % 50 == 0) check_cfg(c);
    end
    for (int c = 0; c < NumChannels; c++) check_cfg(c);
    // Outside the channel range
    begin
      logic error;
      logic [31:0] rdata;
      access (1'b0, NumChannels, 8'h00, '0, error, rdata);
      check(error, "read beyond the last channel answers an error");
      access (1'b1, NumChannels + 3, 8'h04, 32'h1, error, rdata);
      check(error, "write beyond the last channel answers an error");
    end
  endtask

  task automatic test_lock();
    configure_channels();
    min_bank_delay = 12;
    max_bank_delay = 30;
    for (int n = 0; n < 400; n++) begin
      int c = $urandom_range(0, 7) * 8 + $urandom_range(0, 7);
      logic [7:0] offset = random_offset();
      int r = $urandom_range(0, 9);
      if (r < 2) begin
        logic [31:0] bits = {22'd0, 2'($urandom_range(0, 3)), 6'd0, 2'($urandom_range(0, 3))};
        command(c, bits);
        // A configuration write straight after a start or stop, before the bank takes it
        if ($urandom_range(0, 1) && is_rw(offset) && offset[1:0] == 0) begin
          write_reg(c, offset, $urandom(), is_config(offset) &&
                    ((bits[1:0] != 0 && !last_refused) || !channel_idle(c)));
        end
      end else if (r < 8 && is_rw(offset) && offset[1:0] == 0) begin
        bit refuse = is_config(offset) && !channel_idle(c);
        // The status seen by channel control lags the model by one cycle
        if (bank_queue[c].size() == 0) write_reg(c, offset, $urandom(), refuse);
      end else if (offset != 8'h88) begin
        read_reg(c, offset);
      end
      if (n % 20 == 0) repeat ($urandom_range(0, 30)) @(posedge clk);
    end
    for (int c = 0; c < NumChannels; c++) check_cfg(c);
  endtask

  task automatic test_commands();
    configure_channels();
    for (int n = 0; n < 1500; n++) begin
      int c = $urandom_range(0, NumChannels - 1);
      if ($urandom_range(0, 2) == 0) begin
        logic [7:0] offset = 8'h60 + 8'($urandom_range(0, 11) * 4);
        if (offset == 8'h88) offset = 8'h8C;
        write_reg(c, offset, $urandom(), 1'b0);
        if ($urandom_range(0, 3) == 0 && channel_idle(c)) begin
          logic [7:0] comp = $urandom_range(0, 1) ? 8'h38 : 8'h58;
          if (bank_queue[c].size() == 0)
            write_reg(c, comp + 8'(4 * $urandom_range(0, 1)), $urandom(), 1'b0);
        end
      end else begin
        command(c, {22'd0, 2'($urandom_range(0, 3)), 6'd0, 2'($urandom_range(0, 3))});
      end
    end
    // Generation wraps modulo 16
    for (int n = 0; n < 40; n++) command(5, 32'h1 << (n % 2));
  endtask

  task automatic test_status();
    configure_channels();
    for (int n = 0; n < 600; n++) begin
      int   c = $urandom_range(0, NumChannels - 1);
      logic error;
      logic [31:0] st, pos, phase, cycles, carr, flo, fhi, sec;
      int unsigned first, last, k;
      chan_state_e state_first;
      logic [3:0] gen_first;
      if ($urandom_range(0, 4) == 0) begin
        command(c, {30'd0, 2'($urandom_range(1, 2))});
      end
      first = tick[c];
      state_first = bank_state[c];
      gen_first = bank_gen[c];
      access (1'b0, c, 8'hA0, '0, error, st);
      last = tick[c];
      if (bank_state[c] == state_first && bank_gen[c] == gen_first) begin
        check(st[1:0] == state_first && st[7:4] == gen_first, $sformatf(
              "STATUS %08h, bank state %0d gen %0d", st, state_first, gen_first));
      end
      check(!error, "STATUS read OK");
      // Reads of other registers and channels in between leave the snapshot alone
      repeat ($urandom_range(
          0, 3
      )) begin
        logic [31:0] other;
        access (1'b0, $urandom_range(0, NumChannels - 1), 8'($urandom_range(0, 8'h27) * 4), '0,
                error, other);
      end
      access (1'b0, c, 8'hA4, '0, error, pos);
      access (1'b0, c, 8'hA8, '0, error, phase);
      access (1'b0, c, 8'hAC, '0, error, cycles);
      access (1'b0, c, 8'hB0, '0, error, carr);
      access (1'b0, c, 8'hB4, '0, error, flo);
      access (1'b0, c, 8'hB8, '0, error, fhi);
      access (1'b0, c, 8'hBC, '0, error, sec);
      k = {first[31:16], pos[15:0]};
      if (k < first) k += 32'h1_0000;
      check(k >= first && k <= last, $sformatf(
            "snapshot tick %0d outside [%0d, %0d]", k, first, last));
      begin
        automatic chan_status_t s = status_at(c, k);
        begin
          check(st[8] == s.start_late, "STATUS start late");
          check(st[10] == s.aid_on, "STATUS aiding on");
          check(pos == {2'b00, s.chip, s.epoch}, $sformatf("CODE_POS %08h", pos));
          check(phase == s.code_frac[47:16], $sformatf("CODE_PHASE %08h", phase));
          check(cycles == s.carr_cycles, $sformatf("CARR_CYCLES %08h", cycles));
          check(carr == s.carr_phase[47:16], $sformatf("CARR_PHASE %08h", carr));
          check({fhi[15:0], flo} == s.carr_freq && fhi[31:16] == 0, $sformatf(
                "CARR_FREQ_NOW %08h %08h", fhi, flo));
          check(sec == {6'd0, s.pilot_sec_index, 6'd0, s.data_sec_index}, $sformatf(
                "SEC_POS %08h", sec));
        end
      end
      check(st[31:11] == 0 && st[9] == 0 && st[3:2] == 0, $sformatf(
            "STATUS reserved bits %08h", st));
      // Snapshot registers refuse writes
      write_reg(c, 8'hA4 + 8'(4 * $urandom_range(0, 6)), $urandom(), 1'b1);
      write_reg(c, 8'hA0, $urandom(), 1'b1);
    end
  endtask

  initial begin
    string name;
    rst_n = 1'b0;
    req   = '0;
    for (int c = 0; c < NumChannels; c++) begin
      model_gen[c] = '0;
      tick[c] = c * 1000;
      bank_last_due[c] = 0;
      for (int i = 0; i < 64; i++) model_reg[c][i] = '0;
    end
    if (!$value$plusargs("TEST=%s", name)) name = "regs";
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    case (name)
      "regs": test_regs();
      "lock": test_lock();
      "commands": test_commands();
      "status": test_status();
      "start_refused": test_start_refused();
      default: $fatal(1, "unknown test %s", name);
    endcase
    repeat (10) @(posedge clk);
    check(seen_cmds.size() == 0, "no command without a COMMAND write");
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
