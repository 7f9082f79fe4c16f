// Unit testbench of lgn_corr_bank against the channel model
module tb_corr_bank;

  import lgn_pkg::*;
  import bank_model_pkg::*;

  localparam int unsigned BankIndex = 1;
  localparam int unsigned CramLatency = 3;
  // The configuration of all eight channels is written and read back before the first sample
  localparam longint FirstBusCycle = 300;
  localparam longint WatchdogMargin = 2000;
  localparam int AllSent = -2;
  localparam int AnyCount = -1;
  localparam int AtLeastOne = -3;

  logic clk;
  logic rst_n = 1'b0;
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // DUT ports
  sample_bus_t bus;
  logic [SlotW-1:0] slot;
  logic slot_valid;
  chan_cfg_t [SlotsPerBank-1:0] cfg;
  cfg_req_t cfg_req;
  cfg_rsp_t cfg_rsp;
  logic [MaxBands-1:0][CarrFreqW-1:0] band_if;
  logic cmd_valid;
  chan_cmd_t cmd;
  logic update_valid;
  nco_update_t update;
  logic meas_latch;
  logic [SlotsPerBank-1:0][LockStatusW-1:0] lock_status;
  meas_shadow_t [SlotsPerBank-1:0] shadow;
  chan_status_t [SlotsPerBank-1:0] status;
  logic dump_valid;
  epoch_dump_t dump;
  logic capture_valid;
  capture_t capture;
  logic cram_req, cram_gnt, cram_rvalid;
  cram_read_t  cram_read;
  cram_rdata_t cram_rdata;
  logic update_late, update_stale, start_late;

  lgn_corr_bank #(
      .BankIndex(BankIndex)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bus_i          (bus),
      .slot_i         (slot),
      .slot_valid_i   (slot_valid),
      .cfg_req_i      (cfg_req),
      .cfg_rsp_o      (cfg_rsp),
      .band_if_i      (band_if),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .update_valid_i (update_valid),
      .update_i       (update),
      .meas_latch_i   (meas_latch),
      .lock_status_i  (lock_status),
      .shadow_o       (shadow),
      .status_o       (status),
      .dump_valid_o   (dump_valid),
      .dump_o         (dump),
      .capture_valid_o(capture_valid),
      .capture_o      (capture),
      .cram_req_o     (cram_req),
      .cram_read_o    (cram_read),
      .cram_gnt_i     (cram_gnt),
      .cram_rvalid_i  (cram_rvalid),
      .cram_rdata_i   (cram_rdata),
      .update_late_o  (update_late),
      .update_stale_o (update_stale),
      .start_late_o   (start_late)
  );

  // Bookkeeping

  longint cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  int checks = 0;
  int errors = 0;
  string test_name;
  longint run_samples;
  int meas_period;
  int skip_period;
  int expect_late;
  int expect_stale;
  int expect_late_starts;
  int expect_applied;
  bit expect_two_steps;
  bit constant_samples;
  int min_dumps;
  sample_index_t index_base;
  int expect_dumps[SlotsPerBank];
  bit verbose;
  longint watchdog_cycles;

  chan_model models[SlotsPerBank];

  typedef struct {
    longint read;
    int slot;
    sample_index_t index;
    iq4_t [MaxBands-1:0] band;
    bit meas;
  } pass_t;

  typedef struct {
    longint at;
    chan_cmd_t cmd;
  } cmd_event_t;

  typedef struct {
    longint at;
    nco_update_t update;
  } update_event_t;

  typedef struct {
    longint cycle;
    cram_rdata_t data;
  } response_t;

  typedef struct {
    longint cycle;
    bit is_update;
    chan_cmd_t cmd;
    nco_update_t update;
  } action_t;

  typedef struct {
    cfg_req_t req;
    logic [31:0] expected;
  } cfg_access_t;

  pass_t passes[$];
  cfg_access_t cfg_accesses[$];
  logic [31:0] cfg_expected[$];
  logic [SlotsPerBank-1:0][LockStatusW-1:0] lock_history[longint];
  cmd_event_t cmd_events[$];
  update_event_t update_events[$];
  response_t responses[$];
  action_t actions[$];
  longint last_update_cycle = -100;
  int dumps_seen = 0;
  int dumps_per_chan[SlotsPerBank];
  int late_pulses = 0;
  int stale_pulses = 0;
  int start_late_pulses = 0;
  int stale_owed = 0;
  int stale_doubles = 0;
  int expect_stale_doubles;
  int captures_seen = 0;
  int capture_refusals = 0;
  int expect_aid;
  int expect_dropped;
  int expect_captures;
  int expect_refusals;
  bit check_continuity;
  // Largest step of the total frequency between samples outside an aiding term move
  longint max_freq_step;
  logic signed [CarrFreqW-1:0] last_freq[SlotsPerBank];
  bit last_freq_valid[SlotsPerBank];
  sample_index_t last_dump_index[SlotsPerBank];
  logic [EpochW-1:0] last_dump_epoch[SlotsPerBank];
  int updates_sent = 0;
  bit closed_loop[SlotsPerBank];
  int loop_delay = 80;
  int loop_send_after = 20;
  bit loop_corrections = 0;
  // Every loop update carries corrections of both components
  bit loop_corrections_all = 0;
  // Code word of the loop's updates, random when zero
  real loop_code = 0.0;

  // Samples on which host corrections were taken, and the last samples of epochs
  localparam int EdgeSamples = 80;
  bit edge_corrections = 0;
  int cram_grant_wait = 0;
  int cram_waited = 0;
  longint host_taken[$];
  longint epoch_ends[$];

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%0d: check failed: %s", cycle, what);
    end
  endfunction

  function automatic longint cycle_of(sample_index_t index, int slot_number);
    return FirstBusCycle + 8 * longint'(index - index_base) + longint'(slot_number);
  endfunction

  function automatic void schedule_cmd(longint at, chan_cmd_t c);
    action_t a;
    a.cycle = at;
    a.is_update = 0;
    a.cmd = c;
    actions.push_back(a);
  endfunction

  function automatic void schedule_update(longint at, nco_update_t u);
    action_t a;
    a.cycle = at;
    a.is_update = 1;
    a.update = u;
    actions.push_back(a);
  endfunction

  // Configuration functions. Their int arguments are cut to the field widths.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic longint word_of(real value);
    return longint'(value * (2.0 ** 48));
  endfunction

  function automatic comp_cfg_t lfsr_comp(logic [15:0] init_b, int stages, logic [13:0] short_len);
    comp_cfg_t c;
    c = '0;
    c.src = SrcLfsr;
    c.lfsr.stages_a = LfsrStagesW'(stages);
    c.lfsr.stages_b = LfsrStagesW'(stages);
    if (stages == 10) begin
      c.lfsr.taps_a = 16'h0204;
      c.lfsr.taps_b = 16'h03A6;
    end else begin
      c.lfsr.taps_a = 16'h0021 | (16'h1 << (stages - 1));
      c.lfsr.taps_b = 16'h002B | (16'h1 << (stages - 1));
    end
    c.lfsr.init_a = 16'((32'h1 << stages) - 1);
    c.lfsr.init_b = init_b;
    c.lfsr.short_len_a = short_len;
    return c;
  endfunction

  function automatic comp_cfg_t mem_comp(int base, bit boc, int sec_base, int sec_len);
    comp_cfg_t c;
    c = '0;
    c.src = SrcMemory;
    c.boc = boc;
    c.mem_base = CramAddrW'(base);
    c.sec_base = CramAddrW'(sec_base);
    c.sec_len = SecLenW'(sec_len);
    return c;
  endfunction

  function automatic chan_cfg_t chan_config(band_e band_sel, int code_len, int d_early, int d_very,
                                            int ratio, comp_cfg_t data, comp_cfg_t pilot);
    chan_cfg_t c;
    c = '0;
    c.band = band_sel;
    c.code_len = ChipW'(code_len);
    c.early_spacing = SpacingW'(d_early);
    c.very_early_spacing = SpacingW'(d_very);
    c.code_ratio = CodeRatioW'(ratio);
    // Dump records on for odd early spacings, so that dumps show both values
    c.dump_record_en = d_early[0];
    c.data = data;
    c.pilot = pilot;
    return c;
  endfunction

  function automatic comp_start_t comp_start(comp_cfg_t c, int chip, int sec_index);
    comp_start_t s;
    lfsr_state_t st;
    s = '0;
    if (c.src == SrcLfsr) begin
      st = lfsr_at_chip(c.lfsr, chip);
      s.state_a = st.a;
      s.state_b = st.b;
      s.count_a = ChipW'(st.count);
    end
    s.sec_index = (c.sec_len > 1) ? SecIndexW'(sec_index % int'(c.sec_len)) : '0;
    return s;
  endfunction

  function automatic chan_cmd_t start_cmd(int slot_number, int gen, sample_index_t start_index,
                                          real carr, int carr_rate, real code, int chip, real frac,
                                          int sec_data, int sec_pilot);
    chan_cmd_t c;
    c = '0;
    c.op = CmdStart;
    c.chan = chan_t'(BankIndex * SlotsPerBank + slot_number);
    c.gen = gen_t'(gen);
    c.start_index = start_index;
    c.carr_freq = CarrFreqW'(word_of(carr));
    c.carr_rate = CarrRateW'(carr_rate);
    c.code_freq = CodeFreqW'(word_of(code));
    c.chip = ChipW'(chip);
    c.code_frac = CodeFracW'(word_of(frac));
    c.data = comp_start(cfg[slot_number].data, chip, sec_data);
    c.pilot = comp_start(cfg[slot_number].pilot, chip, sec_pilot);
    return c;
  endfunction

  // Aiding command with a Doppler in cycles/sample and a rate in the unit of R
  function automatic chan_cmd_t aid_cmd(int slot_number, int gen, bit on, real doppler, int rate);
    chan_cmd_t c;
    c = '0;
    c.op = CmdAid;
    c.chan = chan_t'(BankIndex * SlotsPerBank + slot_number);
    c.gen = gen_t'(gen);
    c.aid.on = on;
    c.aid.freq = AidFreqW'(word_of(doppler));
    c.aid.rate = AidRateW'(rate);
    return c;
  endfunction

  function automatic chan_cmd_t capture_cmd(int slot_number, int gen);
    chan_cmd_t c;
    c = '0;
    c.op = CmdCapture;
    c.chan = chan_t'(BankIndex * SlotsPerBank + slot_number);
    c.gen = gen_t'(gen);
    return c;
  endfunction

  function automatic chan_cmd_t stop_cmd(int slot_number, int gen);
    chan_cmd_t c;
    c = '0;
    c.op = CmdStop;
    c.chan = chan_t'(BankIndex * SlotsPerBank + slot_number);
    c.gen = gen_t'(gen);
    return c;
  endfunction

  function automatic nco_update_t make_update(int slot_number, int gen, sample_index_t apply_index,
                                              real carr, int carr_rate, real code);
    nco_update_t u;
    u = '0;
    u.chan = chan_t'(BankIndex * SlotsPerBank + slot_number);
    u.gen = gen_t'(gen);
    u.apply_index = apply_index;
    u.carr_freq = CarrFreqW'(word_of(carr));
    u.carr_rate = CarrRateW'(carr_rate);
    u.code_freq = CodeFreqW'(word_of(code));
    return u;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Configuration words in the layout of the channel registers
  function automatic logic [31:0] comp_word(comp_cfg_t c, int w);
    case (w)
      0: return {3'd0, c.lfsr.stages_b, 3'd0, c.lfsr.stages_a, 11'd0, c.boc, 2'd0, c.src};
      1: return {c.lfsr.taps_b, c.lfsr.taps_a};
      2: return {c.lfsr.init_b, c.lfsr.init_a};
      3: return 32'(c.lfsr.short_len_a);
      4: return 32'(c.mem_base);
      default: return {5'd0, c.sec_len, 2'd0, c.sec_base};
    endcase
  endfunction

  function automatic logic [31:0] config_word(chan_cfg_t c, int w);
    case (w)
      0: return {11'd0, c.very_early_spacing, 3'd0, c.early_spacing, 3'd0, c.dump_record_en, 2'd0,
                 c.band};
      1: return 32'(c.code_len);
      2: return 32'(c.code_ratio);
      default: return (w < 9) ? comp_word(c.data, w - 3) : comp_word(c.pilot, w - 9);
    endcase
  endfunction

  // Writes every word of every channel, a word to a channel of another bank that must
  // not land, and reads all of them back
  function automatic void queue_config();
    cfg_access_t a;
    for (int s = 0; s < SlotsPerBank; s++) begin
      for (int w = 0; w < 15; w++) begin
        a.req = '{
            valid: 1'b1,
            write: 1'b1,
            chan: chan_t'(BankIndex * SlotsPerBank + s),
            word: cfg_word_e'(w),
            wdata: config_word(cfg[s], w)
        };
        a.expected = '0;
        cfg_accesses.push_back(a);
      end
    end
    a.req = '{valid: 1'b1, write: 1'b1, chan: chan_t'(2), word: CfgWordCodeLen, wdata: '1};
    cfg_accesses.push_back(a);
    a.req.write = 1'b0;
    cfg_accesses.push_back(a);
    for (int s = 0; s < SlotsPerBank; s++) begin
      for (int w = 0; w < 15; w++) begin
        a.req = '{
            valid: 1'b1,
            write: 1'b0,
            chan: chan_t'(BankIndex * SlotsPerBank + s),
            word: cfg_word_e'(w),
            wdata: '0
        };
        a.expected = config_word(cfg[s], w);
        cfg_accesses.push_back(a);
      end
    end
  endfunction

  // Scenarios

  real if_l1 = 0.2113;
  real if_l5 = -0.1379;

  function automatic void setup_test();
    for (int s = 0; s < SlotsPerBank; s++) cfg[s] = '0;
    band_if[0] = CarrFreqW'(word_of(if_l1));
    band_if[1] = CarrFreqW'(word_of(if_l5));
    run_samples = 3000;
    meas_period = 0;
    skip_period = 0;
    expect_late = 0;
    expect_stale = 0;
    expect_late_starts = 0;
    expect_applied = -1;
    expect_two_steps = 0;
    expect_aid = 0;
    expect_dropped = 0;
    expect_captures = 0;
    expect_refusals = 0;
    expect_stale_doubles = 0;
    check_continuity = 0;
    max_freq_step = 0;
    constant_samples = 0;
    min_dumps = 2;
    index_base = '0;
    for (int s = 0; s < SlotsPerBank; s++) expect_dumps[s] = AnyCount;

    case (test_name)
      "lfsr_ca": begin
        cfg[2] = chan_config(BandL1, 127, 2, 4, 697235, lfsr_comp(16'h2C4, 10, 0), '0);
        schedule_cmd(cycle_of(3, 5), start_cmd(2, 1, 10, if_l1 + 0.00031, 2000, 0.1502, 0, 0.0, 0, 0
                     ));
        run_samples = 4200;
      end

      "mem_boc_sec": begin
        cfg[5] = chan_config(BandL5, 100, 4, 8, 9336885, mem_comp(64, 1, 900, 4),
                             mem_comp(128, 1, 910, 25));
        schedule_cmd(cycle_of(2, 3), start_cmd(
                     5, 3, 50, if_l5 - 0.00012, -700, 0.1213, 3, 0.4, 1, 17));
        run_samples = 3600;
      end

      "eight_channels": begin
        cfg[0] = chan_config(BandL1, 63, 1, 1, 697235, lfsr_comp(16'h0051, 6, 0), '0);
        cfg[1] = chan_config(BandL5, 90, 3, 16, 9336885, mem_comp(10, 0, 700, 10),
                             lfsr_comp(16'h0013, 7, 50));
        cfg[2] =
            chan_config(BandL1, 127, 8, 8, 697235, mem_comp(20, 1, 0, 0), mem_comp(30, 1, 710, 33));
        cfg[3] = chan_config(BandL5, 72, 2, 3, 16777215, '0, lfsr_comp(16'h00A5, 9, 0));
        cfg[4] = chan_config(BandL1, 95, 5, 12, 697235, lfsr_comp(16'h01F0, 10, 40), '0);
        cfg[5] = chan_config(BandL5, 64, 4, 4, 9336885, mem_comp(40, 0, 720, 2),
                             mem_comp(50, 0, 730, 1024));
        cfg[6] = chan_config(BandL1, 110, 6, 14, 12345, lfsr_comp(16'h0333, 10, 0),
                             mem_comp(60, 1, 740, 7));
        cfg[7] = chan_config(BandL5, 81, 1, 2, 9336885, lfsr_comp(16'h000F, 5, 0),
                             lfsr_comp(16'h001A, 5, 9));
        for (int s = 0; s < SlotsPerBank; s++) begin
          real code;
          code = 0.11 + 0.012 * s;
          schedule_cmd(cycle_of(64'(1 + s), (3 * s) % 8), start_cmd(
                       s,
                       s + 2,
                       60 + 7 * s,
                       ((s % 2 != 0) ? if_l5 : if_l1) + 0.0002 * (s - 4),
                       150 * s - 500,
                       code,
                       (11 * s) % 50,
                       0.07 * s,
                       s,
                       3 * s
                       ));
        end
        run_samples = 3000;
      end

      "start_chip": begin
        cfg[3] = chan_config(BandL1, 101, 3, 6, 697235, lfsr_comp(16'h0155, 10, 37),
                             lfsr_comp(16'h00C3, 8, 0));
        schedule_cmd(cycle_of(4, 2), start_cmd(3, 5, 30, if_l1 - 0.0004, 0, 0.1771, 57, 0.83, 0, 0
                     ));
        cfg[6] = chan_config(BandL5, 64, 2, 5, 9336885, mem_comp(200, 0, 0, 0), '0);
        schedule_cmd(cycle_of(6, 0), start_cmd(6, 9, 45, if_l5 + 0.0001, 0, 0.141, 40, 0.6, 0, 0));
        run_samples = 2600;
      end

      "restart": begin
        cfg[1] = chan_config(BandL1, 80, 2, 6, 697235, lfsr_comp(16'h0200, 10, 0),
                             mem_comp(300, 1, 800, 5));
        schedule_cmd(cycle_of(2, 0), start_cmd(1, 1, 40, if_l1, 0, 0.13, 0, 0.0, 0, 2));
        // Stop in mid-epoch, then start again under a new generation
        schedule_cmd(cycle_of(1100, 6), stop_cmd(1, 2));
        schedule_cmd(cycle_of(1150, 3), start_cmd(
                     1, 3, 1200, if_l1 + 0.0001, 300, 0.12, 12, 0.25, 0, 4));
        // Start again while running
        schedule_cmd(cycle_of(2100, 1), start_cmd(1, 4, 2150, if_l1 - 0.0002, 0, 0.14, 0, 0.5, 0, 0
                     ));
        // Start again while the code RAM reads of the first start are in flight, on another
        // word, so that a read that is not discarded gives wrong code bits
        cfg[6] = chan_config(BandL1, 100, 2, 6, 697235, mem_comp(320, 0, 810, 9), '0);
        for (int k = 0; k < 6; k++) begin
          schedule_cmd(cycle_of(300 + 200 * k, 4), start_cmd(
                       6, 2 * k, 330 + 200 * k, if_l1, 0, 0.13, 0, 0.0, 0, 0));
          schedule_cmd(cycle_of(64'(300 + 200 * k), 4) + longint'(k) + 64'sd1, start_cmd(
                       6, 2 * k + 1, 340 + 200 * k, if_l1, 0, 0.13, 45 + k, 0.0, 0, 3));
        end
        run_samples = 3200;
      end

      "update_exact": begin
        cfg[4] = chan_config(BandL1, 70, 2, 4, 697235, lfsr_comp(16'h0111, 10, 0),
                             mem_comp(400, 1, 820, 20));
        schedule_cmd(cycle_of(2, 7), start_cmd(4, 7, 40, if_l1 + 0.0003, 0, 0.12, 0, 0.0, 0, 0));
        closed_loop[4] = 1;
        loop_corrections = 1;
        expect_applied = AllSent;
        run_samples = 3200;
      end

      "update_late": begin
        cfg[7] = chan_config(BandL5, 70, 2, 4, 9336885, lfsr_comp(16'h0111, 10, 0), '0);
        schedule_cmd(cycle_of(2, 7), start_cmd(7, 7, 40, if_l5 + 0.0003, 0, 0.12, 0, 0.0, 0, 0));
        // Apply index already passed, and one due in the same sample the update arrives
        schedule_update(cycle_of(900, 4), make_update(7, 7, 850, if_l5 + 0.0002, 100, 0.121));
        schedule_update(cycle_of(1500, 0), make_update(7, 7, 1500, if_l5 + 0.0001, 0, 0.122));
        schedule_update(cycle_of(2000, 0), make_update(7, 7, 2001, if_l5, 0, 0.123));
        expect_late = 2;
        expect_applied = 3;
        run_samples = 2600;
      end

      "update_stale": begin
        cfg[0] = chan_config(BandL1, 70, 2, 4, 697235, lfsr_comp(16'h0111, 10, 0), '0);
        schedule_cmd(cycle_of(2, 7), start_cmd(0, 7, 40, if_l1 + 0.0003, 0, 0.12, 0, 0.0, 0, 0));
        begin
          nco_update_t u;
          schedule_update(cycle_of(500, 2), make_update(0, 6, 600, if_l1, 0, 0.13));
          schedule_update(cycle_of(700, 2), make_update(1, 0, 800, if_l1, 0, 0.13));
          u = make_update(0, 7, 900, if_l1, 0, 0.13);
          u.aid_on = 1'b1;
          schedule_update(cycle_of(800, 2), u);
          // Replaced before it is due by one that applies
          schedule_update(cycle_of(1000, 2), make_update(0, 7, 1100, if_l1 + 0.001, 0, 0.13));
          schedule_update(cycle_of(1010, 2), make_update(0, 7, 1120, if_l1 - 0.001, 0, 0.11));
          // Other bank
          u = make_update(0, 7, 1300, if_l1, 0, 0.2);
          u.chan = 6'd2;
          schedule_update(cycle_of(1200, 2), u);
        end
        schedule_cmd(cycle_of(1500, 0), stop_cmd(0, 8));
        schedule_update(cycle_of(1600, 0), make_update(0, 8, 1700, if_l1, 0, 0.13));
        expect_stale = 4;
        expect_dropped = 1;
        expect_applied = 1;
        run_samples = 1800;
      end

      "two_steps": begin
        cfg[2] = chan_config(BandL5, 90, 1, 1, 16777215, mem_comp(500, 1, 840, 3),
                             lfsr_comp(16'h0077, 10, 0));
        schedule_cmd(cycle_of(2, 1), start_cmd(2, 2, 40, if_l5 + 0.002, 0, 0.2131, 0, 0.0, 0, 0));
        cfg[3] = chan_config(BandL1, 90, 3, 9, 16777215, lfsr_comp(16'h0077, 10, 0), '0);
        schedule_cmd(cycle_of(3, 1), start_cmd(3, 2, 41, if_l1 - 0.003, 5000, 0.2345, 7, 0.9, 0, 0
                     ));
        expect_two_steps = 1;
        run_samples = 2400;
      end

      "meas_latch": begin
        cfg[1] = chan_config(BandL1, 70, 2, 4, 697235, lfsr_comp(16'h0111, 10, 0), '0);
        cfg[6] = chan_config(BandL5, 90, 3, 7, 9336885, lfsr_comp(16'h0101, 10, 0), '0);
        schedule_cmd(cycle_of(2, 7), start_cmd(1, 7, 40, if_l1 + 0.0003, -20000, 0.12, 0, 0.0, 0, 0
                     ));
        schedule_cmd(cycle_of(5, 2), start_cmd(6, 1, 300, if_l5 - 0.0003, 20000, 0.17, 0, 0.0, 0, 0
                     ));
        // Stopped channel shows as not running in later measurements
        schedule_cmd(cycle_of(900, 3), stop_cmd(1, 8));
        meas_period = 37;
        run_samples = 1500;
      end

      "start_late": begin
        cfg[2] = chan_config(BandL1, 70, 2, 4, 697235, lfsr_comp(16'h0111, 10, 0), '0);
        schedule_cmd(cycle_of(100, 4), start_cmd(2, 1, 20, if_l1, 0, 0.12, 5, 0.0, 0, 0));
        // Start command in the sample period just before its start index
        cfg[5] = chan_config(BandL1, 70, 2, 4, 697235, lfsr_comp(16'h0111, 10, 0), '0);
        schedule_cmd(cycle_of(199, 1), start_cmd(5, 1, 200, if_l1, 0, 0.12, 5, 0.0, 0, 0));
        cfg[6] = chan_config(BandL1, 70, 2, 4, 697235, lfsr_comp(16'h0111, 10, 0), '0);
        schedule_cmd(cycle_of(197, 2), start_cmd(6, 1, 200, if_l1, 0, 0.12, 5, 0.0, 0, 0));
        // Arrives in the cycle the slot of sample 199 is read, so it primes at 200 and
        // starts one sample late
        cfg[7] = chan_config(BandL5, 70, 2, 4, 9336885, lfsr_comp(16'h0111, 10, 0), '0);
        schedule_cmd(cycle_of(199, 7), start_cmd(7, 1, 200, if_l5, 0, 0.12, 5, 0.0, 0, 0));
        // One cycle earlier it is in time
        cfg[4] = chan_config(BandL5, 70, 2, 4, 9336885, lfsr_comp(16'h0111, 10, 0), '0);
        schedule_cmd(cycle_of(199, 4) - 1, start_cmd(4, 1, 200, if_l5, 0, 0.12, 5, 0.0, 0, 0));
        expect_late_starts = 2;
        run_samples = 1500;
      end

      "sec_correct": begin
        cfg[3] = chan_config(BandL5, 60, 2, 4, 9336885, lfsr_comp(16'h0111, 10, 0),
                             mem_comp(600, 0, 860, 20));
        schedule_cmd(cycle_of(2, 7), start_cmd(3, 7, 40, if_l5, 0, 0.12, 0, 0.0, 0, 5));
        begin
          chan_cmd_t c;
          c = '0;
          c.op = CmdSecCorrect;
          c.chan = chan_t'(BankIndex * SlotsPerBank + 3);
          c.pilot_corr.valid = 1'b1;
          c.pilot_corr.amount = 10'd13;
          schedule_cmd(cycle_of(900, 5), c);
          c.data_corr.valid = 1'b1;
          c.pilot_corr.amount = 10'd19;
          schedule_cmd(cycle_of(1400, 0), c);
        end
        closed_loop[3] = 1;
        loop_corrections = 1;
        run_samples = 2200;
      end

      "eight_channels_loop": begin
        for (int s = 0; s < SlotsPerBank; s++) begin
          cfg[s] = chan_config(
              band_e'(s % 2),
              50 + 9 * s,
              1 + s % 3,
              4 + s,
              697235 + 100000 * s,
              (s % 3 == 0) ? mem_comp(
                  100 * s, 1'(s % 2), 950 + s, 2 + s
              ) : lfsr_comp(
                  16'(17 * s + 1), 10, 0
              ),
              (s % 4 == 1) ? '0 : mem_comp(
                  100 * s + 50, 1, 970 + s, 3 + 2 * s)
          );
          schedule_cmd(cycle_of(2, s), start_cmd(
                       s, 1, 40, ((s % 2 != 0) ? if_l5 : if_l1), 0, 0.125, 0, 0.0, 1, 2));
          closed_loop[s] = 1;
        end
        loop_corrections = 1;
        meas_period = 53;
        run_samples = 3000;
      end

      "restart_stages": begin
        // Stops and restarts at every cycle offset around the slot's read, so that each
        // stage of a pass in flight is cut once, with loop updates in flight
        cfg[3] = chan_config(BandL5, 20, 2, 5, 9336885, lfsr_comp(16'h0123, 10, 0),
                             mem_comp(700, 1, 880, 6));
        schedule_cmd(cycle_of(2, 0), start_cmd(3, 1, 30, if_l5, 0, 0.16, 0, 0.0, 0, 1));
        for (int k = 0; k < 10; k++) begin
          longint base;
          base = 400 + 600 * k;
          schedule_cmd(cycle_of(base, 3) + longint'(k) - 64'sd5, stop_cmd(3, 2 * k + 2));
          schedule_cmd(cycle_of(base + 300, 3) + longint'(k) - 64'sd5, start_cmd(
                       3, 2 * k + 3, base + 330, if_l5 + 0.0001 * k, 0, 0.16, k, 0.1 * k, 0, k));
          // Start again while running
          if (k % 2 == 1) begin
            schedule_cmd(cycle_of(base + 500, 3) + longint'(k) - 64'sd5, start_cmd(
                         3, 0, base + 505, if_l5, 0, 0.161, 2 * k, 0.0, 0, 0));
          end
        end
        closed_loop[3] = 1;
        // Loop updates of a stopped generation are dropped, as many as the timing gives
        expect_stale = AnyCount;
        run_samples = 6500;
      end

      "skipped_samples": begin
        // Some samples lose their last four slots, some all eight, as after strobe
        // timing errors. The channels of those slots skip the sample.
        for (int s = 0; s < SlotsPerBank; s += 2) begin
          cfg[s] = chan_config(
              band_e'(s / 2 % 2),
              40 + 11 * s,
              2,
              5,
              697235,
              lfsr_comp(
                  16'(37 * s + 5), 10, 0
              ),
              mem_comp(
                  20 * s, 1, 990, 7)
          );
          schedule_cmd(cycle_of(64'(2 + s), s), start_cmd(s, 1, 40, if_l1, 0, 0.13, s, 0.0, 0, 1));
          closed_loop[s] = 1;
        end
        loop_corrections = 1;
        skip_period = 23;
        meas_period = 31;
        // A lost sample before an update's sample makes that update late
        expect_late = AnyCount;
        run_samples = 3000;
      end

      "saturation": begin
        // All-zero data code and all-one pilot code on a still carrier, so the data taps
        // saturate upward and the pilot taps downward within one epoch
        for (int w = 0; w < 32; w++) begin
          cram_mem[1000+w] = '0;
          cram_mem[1100+w] = '1;
        end
        cfg[0] =
            chan_config(BandL1, 1023, 2, 4, 0, mem_comp(1000, 0, 0, 0), mem_comp(1100, 0, 0, 0));
        schedule_cmd(cycle_of(2, 0), start_cmd(0, 1, 40, 0.0, 0, 0.006, 0, 0.5, 0, 0));
        constant_samples = 1;
        min_dumps = 1;
        run_samples = 175000;
      end


      "stop_at_dump": begin
        // Exactly one eighth-chip per sample and no aiding, so the prompt of a channel
        // started at chip 0 on sample 100 ends epoch 0 on sample 263 (8 x 20 + 103). A stop
        // that kills the write-back of that pass drops the dump, one a cycle later keeps it.
        cfg[2] = chan_config(BandL1, 20, 2, 4, 0, lfsr_comp(16'h0123, 10, 0), '0);
        cfg[5] = chan_config(BandL1, 20, 2, 4, 0, lfsr_comp(16'h0123, 10, 0), '0);
        schedule_cmd(cycle_of(20, 0), start_cmd(2, 1, 100, if_l1, 0, 0.125, 0, 0.0, 0, 0));
        schedule_cmd(cycle_of(20, 1), start_cmd(5, 1, 100, if_l1, 0, 0.125, 0, 0.0, 0, 0));
        schedule_cmd(cycle_of(263, 2) + 3, stop_cmd(2, 2));
        schedule_cmd(cycle_of(263, 5) + 4, stop_cmd(5, 2));
        expect_dumps[2] = 1;
        expect_dumps[5] = 2;
        min_dumps = 1;
        run_samples = 400;
      end

      "sec_correct_edge": begin
        // One eighth-chip per sample, so the 20-chip epochs of a channel started at chip 0
        // on sample 200 end on samples 363 + 160 k. A host correction lands on each of the
        // last 80 samples of an epoch, one per epoch, alternating data and pilot, with
        // secondary codes of 100 bits so that corrections move to other code RAM words.
        cfg[5] = chan_config(BandL1, 20, 2, 4, 0, mem_comp(40, 0, 900, 100),
                             mem_comp(60, 1, 910, 100));
        schedule_cmd(cycle_of(20, 5), start_cmd(5, 1, 200, if_l1, 0, 0.125, 0, 0.0, 11, 47));
        for (int k = 0; k < EdgeSamples; k++) begin
          chan_cmd_t c;
          longint target;
          target = 363 + 160 * (k + 1) - k;
          c = '0;
          c.op = CmdSecCorrect;
          c.chan = chan_t'(BankIndex * SlotsPerBank + 5);
          c.gen = gen_t'(1);
          if (k % 2 == 0) begin
            c.data_corr.valid = 1'b1;
            c.data_corr.amount = SecIndexW'(1 + (37 * k) % 99);
          end else begin
            c.pilot_corr.valid = 1'b1;
            c.pilot_corr.amount = SecIndexW'(1 + (53 * k) % 99);
          end
          // Seen first by the pass of the target sample
          schedule_cmd(cycle_of(target, 5) - 1, c);
        end
        // Each code RAM read waits 100 cycles for its grant, as on a loaded code RAM
        cram_grant_wait = 100;
        edge_corrections = 1;
        min_dumps = 80;
        run_samples = 363 + 160 * (EdgeSamples + 2);
      end

      "sec_len_one": begin
        // Secondary lengths of one, the shortest that reads no secondary word, with host
        // corrections that only set the sync flag
        cfg[2] = chan_config(BandL1, 70, 2, 4, 697235, mem_comp(400, 0, 820, 1),
                             mem_comp(450, 1, 830, 1));
        schedule_cmd(cycle_of(2, 2), start_cmd(2, 4, 40, if_l1 + 0.0002, 0, 0.12, 0, 0.0, 0, 0));
        begin
          chan_cmd_t c;
          c = '0;
          c.op = CmdSecCorrect;
          c.chan = chan_t'(BankIndex * SlotsPerBank + 2);
          c.data_corr.valid = 1'b1;
          schedule_cmd(cycle_of(900, 5), c);
          c.pilot_corr.valid = 1'b1;
          schedule_cmd(cycle_of(1500, 1), c);
        end
        run_samples = 2200;
      end

      "index_carry": begin
        // Sample indices cross 2^32, with an update applied on 2^32 exactly
        index_base = 64'h0000_0000_FFFF_FC00;
        cfg[4] = chan_config(BandL5, 50, 2, 4, 9336885, lfsr_comp(16'h0111, 10, 0),
                             mem_comp(800, 1, 890, 5));
        schedule_cmd(cycle_of(index_base + 2, 7), start_cmd(
                     4, 3, index_base + 40, if_l5, 0, 0.12, 0, 0.0, 0, 0));
        schedule_update(cycle_of(index_base + 990, 1), make_update(
                        4, 3, 64'h1_0000_0000, if_l5 + 0.0002, 0, 0.123));
        cfg[6] = chan_config(BandL1, 50, 2, 4, 697235, lfsr_comp(16'h0111, 10, 0), '0);
        schedule_cmd(cycle_of(index_base + 900, 2), start_cmd(
                     6, 3, 64'h1_0000_0000, if_l1, 0, 0.12, 0, 0.0, 0, 0));
        expect_applied = 1;
        run_samples = 2000;
      end

      "aid_fold": begin
        // Aiding switched on, moved, off and on again in mid-epoch on a channel with a
        // 28.8 kHz Doppler and no loop, so the total frequency must only follow its rate
        cfg[2] = chan_config(BandL1, 100, 2, 6, 697235, lfsr_comp(16'h02C4, 10, 0),
                             mem_comp(300, 1, 800, 25));
        schedule_cmd(cycle_of(3, 1), start_cmd(2, 3, 40, if_l1 + 0.0006, 2000, 0.125, 0, 0.0, 0, 4
                     ));
        schedule_cmd(cycle_of(700, 5), aid_cmd(2, 3, 1, 0.0006, 2000));
        schedule_cmd(cycle_of(1500, 0), aid_cmd(2, 3, 1, 0.00061, -5000));
        schedule_cmd(cycle_of(2300, 3), aid_cmd(2, 3, 0, 0.0, 0));
        // Off again is a no-op, then on with a large rate that A integrates
        schedule_cmd(cycle_of(2400, 3), aid_cmd(2, 3, 0, 0.001, 100));
        schedule_cmd(cycle_of(2600, 2), aid_cmd(2, 3, 1, -0.0004, 300000));
        expect_aid = 5;
        check_continuity = 1;
        max_freq_step = 512;
        run_samples = 3400;
      end

      "aid_stale": begin
        // Aiding commands of another generation, for an idle and an armed channel, and two
        // commands before one pass, of which the second wins
        cfg[4] = chan_config(BandL5, 70, 2, 4, 9336885, lfsr_comp(16'h0111, 10, 0), '0);
        cfg[6] = chan_config(BandL1, 70, 2, 4, 697235, lfsr_comp(16'h0111, 10, 0), '0);
        schedule_cmd(cycle_of(2, 7), start_cmd(4, 5, 40, if_l5 - 0.0003, 0, 0.12, 0, 0.0, 0, 0));
        schedule_cmd(cycle_of(3, 2), start_cmd(6, 1, 2000, if_l1, 0, 0.12, 0, 0.0, 0, 0));
        schedule_cmd(cycle_of(300, 0), aid_cmd(4, 4, 1, -0.0003, 100));
        schedule_cmd(cycle_of(320, 0), aid_cmd(1, 0, 1, 0.0003, 100));
        schedule_cmd(cycle_of(340, 0), aid_cmd(6, 1, 1, 0.0003, 100));
        schedule_cmd(cycle_of(600, 4) + 2, aid_cmd(4, 5, 1, -0.0002, 100));
        schedule_cmd(cycle_of(600, 4) + 4, aid_cmd(4, 5, 1, -0.0003, -100));
        // Aiding commands registered in the cycle of the read and the cycle before it
        schedule_cmd(cycle_of(900, 4), aid_cmd(4, 5, 1, -0.00031, 0));
        schedule_cmd(cycle_of(1000, 4) - 1, aid_cmd(4, 5, 0, 0.0, 0));
        // A stop discards a waiting command
        schedule_cmd(cycle_of(1200, 4) + 2, aid_cmd(4, 5, 1, 0.0001, 0));
        schedule_cmd(cycle_of(1200, 4) + 3, stop_cmd(4, 6));
        expect_aid = 3;
        run_samples = 1600;
      end

      "aid_update_drop": begin
        // One eighth-chip per sample and no carrier aiding of the code, so epochs end on
        // samples 263 + 160 k. Aiding changes between a dump and its update at n_e + 80
        // drop that update, except a move of the aiding term.
        cfg[3] = chan_config(BandL1, 20, 2, 4, 0, lfsr_comp(16'h0123, 10, 0),
                             mem_comp(640, 0, 870, 9));
        schedule_cmd(cycle_of(20, 3), start_cmd(3, 2, 100, if_l1 + 0.0005, 0, 0.125, 0, 0.0, 0, 0));
        closed_loop[3] = 1;
        loop_code = 0.125;
        // The dropped updates still apply their corrections
        loop_corrections = 1;
        loop_corrections_all = 1;
        schedule_cmd(cycle_of(583 + 40, 6), aid_cmd(3, 2, 1, 0.0005, 1000));
        schedule_cmd(cycle_of(903 + 40, 1), aid_cmd(3, 2, 1, 0.00052, -1000));
        schedule_cmd(cycle_of(1223 + 50, 2), aid_cmd(3, 2, 0, 0.0, 0));
        schedule_cmd(cycle_of(1543 + 90, 0), aid_cmd(3, 2, 1, 0.0005, 0));
        // Updates of an old generation, dropped on arrival in the cycle in which the passes
        // of samples 662 and 1302 drop theirs, so that one stale pulse is owed
        schedule_update(cycle_of(662, 3) + 3, make_update(3, 1, 700, if_l1, 0, 0.125));
        schedule_update(cycle_of(1302, 3) + 3, make_update(3, 1, 1340, if_l1, 0, 0.125));
        expect_aid = 4;
        expect_dropped = 2;
        expect_stale = 4;
        expect_stale_doubles = 2;
        run_samples = 2200;
      end

      "aid_with_update": begin
        // Aiding commands taken by the pass that applies an update, in every fold case,
        // with the update computed under the new aiding state or under the old one
        cfg[1] = chan_config(BandL1, 90, 3, 6, 697235, lfsr_comp(16'h0155, 10, 0),
                             mem_comp(520, 1, 890, 12));
        schedule_cmd(cycle_of(3, 0), start_cmd(1, 6, 40, if_l1 + 0.0004, 500, 0.121, 0, 0.0, 0, 3
                     ));
        begin
          nco_update_t u;
          int apply[6];
          bit on[6], upd_on[6];
          real doppler[6];
          apply = '{500, 800, 1100, 1400, 1700, 2000};
          on = '{1, 1, 0, 1, 1, 0};
          upd_on = '{1, 1, 0, 0, 1, 1};
          doppler = '{0.0004, 0.00042, 0.0, 0.0003, 0.00035, 0.0};
          for (int k = 0; k < 6; k++) begin
            u = make_update(1, 6, apply[k], if_l1 + 0.00001 * k, 100 * k - 200, 0.1205 + 0.0002 * k);
            u.aid_on = upd_on[k];
            u.pilot_corr.valid = 1'b1;
            u.pilot_corr.amount = SecIndexW'(k + 1);
            u.data_corr.valid = k % 2 == 1;
            schedule_update(cycle_of(apply[k] - 20, 3), u);
            schedule_cmd(cycle_of(apply[k] - 1, 1), aid_cmd(1, 6, on[k], doppler[k], 2000 - 900 * k));
          end
        end
        // A capture answered by a pass that also takes an aiding command and an update.
        // One eighth-chip per sample and no carrier aiding of the code, so epochs end on
        // 263 + 160 k.
        cfg[5] = chan_config(BandL1, 20, 2, 4, 0, lfsr_comp(16'h0123, 10, 0),
                             mem_comp(540, 0, 900, 6));
        schedule_cmd(cycle_of(20, 5), start_cmd(5, 2, 100, if_l1 - 0.0003, -800, 0.125, 0, 0.0, 0,
                                               2));
        begin
          nco_update_t u;
          schedule_cmd(cycle_of(350, 2), capture_cmd(5, 2));
          u = make_update(5, 2, 424, if_l1 + 0.00002, 300, 0.125);
          u.aid_on = 1'b1;
          schedule_update(cycle_of(400, 6), u);
          schedule_cmd(cycle_of(423, 5), aid_cmd(5, 2, 1, -0.0003, -1100));
          schedule_cmd(cycle_of(500, 2), capture_cmd(5, 2));
          u = make_update(5, 2, 584, if_l1 - 0.00001, -300, 0.125);
          schedule_update(cycle_of(560, 6), u);
          schedule_cmd(cycle_of(583, 5), aid_cmd(5, 2, 0, 0.0, 0));
        end
        expect_aid = 8;
        expect_dropped = 2;
        expect_stale = 2;
        expect_applied = 6;
        expect_captures = 2;
        run_samples = 2300;
      end

      "capture": begin
        // Captures armed in mid-epoch, with aiding on, on the last sample of an epoch, and
        // with a host correction waiting for the boundary. Epochs end on 263 + 160 k.
        cfg[5] = chan_config(BandL1, 20, 2, 4, 0, lfsr_comp(16'h0155, 10, 0),
                             mem_comp(660, 1, 880, 25));
        schedule_cmd(cycle_of(20, 5), start_cmd(5, 9, 100, if_l1 - 0.0002, -3000, 0.125, 0, 0.0, 0,
                                               7));
        schedule_cmd(cycle_of(330, 2), capture_cmd(5, 9));
        schedule_cmd(cycle_of(500, 1), aid_cmd(5, 9, 1, -0.0002, -3000));
        schedule_cmd(cycle_of(600, 3), capture_cmd(5, 9));
        // Taken by the pass of sample 903 itself, which ends an epoch
        schedule_cmd(cycle_of(903, 5), capture_cmd(5, 9));
        begin
          chan_cmd_t c;
          c = '0;
          c.op = CmdSecCorrect;
          c.chan = chan_t'(BankIndex * SlotsPerBank + 5);
          c.gen = gen_t'(9);
          c.pilot_corr.valid = 1'b1;
          c.pilot_corr.amount = 10'd11;
          schedule_cmd(cycle_of(1100, 0), c);
        end
        schedule_cmd(cycle_of(1101, 0), capture_cmd(5, 9));
        // Taken by the pass of sample 1383 + 1, one too late for the epoch end before it
        schedule_cmd(cycle_of(1383, 5) + 1, capture_cmd(5, 9));
        expect_aid = 1;
        expect_captures = 5;
        run_samples = 1800;
      end

      "capture_stop": begin
        // Captures cut by a stop, a restart, a start while running and a stop that
        // discards the write-back of the epoch's last sample, and one that answers just
        // before a stop. Epochs end on 263 + 160 k from the first start.
        cfg[6] = chan_config(BandL1, 20, 2, 4, 0, lfsr_comp(16'h0123, 10, 0), '0);
        schedule_cmd(cycle_of(20, 6), start_cmd(6, 1, 100, if_l1, 0, 0.125, 0, 0.0, 0, 0));
        schedule_cmd(cycle_of(300, 2), capture_cmd(6, 1));
        schedule_cmd(cycle_of(350, 2), stop_cmd(6, 2));
        schedule_cmd(cycle_of(380, 2), start_cmd(6, 3, 400, if_l1, 0, 0.125, 0, 0.0, 0, 0));
        // Epochs of this start end on 563 + 160 k
        schedule_cmd(cycle_of(600, 2), capture_cmd(6, 3));
        schedule_cmd(cycle_of(650, 2), start_cmd(6, 4, 700, if_l1, 0, 0.125, 0, 0.0, 0, 0));
        // Epochs end on 863 + 160 k. A stop that cuts the write-back of sample 1023
        schedule_cmd(cycle_of(1000, 2), capture_cmd(6, 4));
        schedule_cmd(cycle_of(1023, 6) + 3, stop_cmd(6, 5));
        schedule_cmd(cycle_of(1050, 2), start_cmd(6, 6, 1100, if_l1, 0, 0.125, 0, 0.0, 0, 0));
        // Epochs end on 1263 + 160 k. This stop comes a cycle after the write-back.
        schedule_cmd(cycle_of(1300, 2), capture_cmd(6, 6));
        schedule_cmd(cycle_of(1423, 6) + 4, stop_cmd(6, 7));
        expect_captures = 1;
        expect_refusals = 3;
        min_dumps = 1;
        run_samples = 1600;
      end

      "capture_idle": begin
        // Captures of an idle channel, an armed one, one of another generation and one for
        // another bank answer at once or not at all, then one of a running channel
        cfg[2] = chan_config(BandL1, 70, 2, 4, 697235, lfsr_comp(16'h0111, 10, 0), '0);
        cfg[3] = chan_config(BandL1, 70, 2, 4, 697235, lfsr_comp(16'h0111, 10, 0), '0);
        schedule_cmd(cycle_of(2, 2), start_cmd(2, 4, 40, if_l1, 0, 0.12, 0, 0.0, 0, 0));
        schedule_cmd(cycle_of(3, 3), start_cmd(3, 1, 5000, if_l1, 0, 0.12, 0, 0.0, 0, 0));
        schedule_cmd(cycle_of(200, 0), capture_cmd(0, 0));
        schedule_cmd(cycle_of(210, 0), capture_cmd(3, 1));
        schedule_cmd(cycle_of(220, 0), capture_cmd(2, 3));
        begin
          chan_cmd_t c;
          c = capture_cmd(2, 4);
          c.chan = 6'd2;
          schedule_cmd(cycle_of(230, 0), c);
        end
        schedule_cmd(cycle_of(240, 0), capture_cmd(2, 4));
        expect_captures = 1;
        expect_refusals = 3;
        run_samples = 1200;
      end

      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endfunction

  // Closed loop: an update at n_e + 80 after every dump, sent 20 samples after the dump
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void loop_update(int slot_number, epoch_dump_t d);
    /* verilator lint_on UNUSEDSIGNAL */
    nco_update_t u;
    u = make_update(slot_number, int'(d.gen), d.index + 64'(loop_delay), 0.0, 0, 0.0);
    u.carr_freq = CarrFreqW'(word_of(((cfg[slot_number].band == BandL5) ? if_l5 : if_l1) +
                                     0.00001 * ($urandom_range(0, 40) - 20)));
    u.carr_rate = CarrRateW'($urandom_range(0, 4000) - 2000);
    u.code_freq = CodeFreqW'(word_of(0.12 + 0.0001 * $urandom_range(0, 100)));
    if (loop_code != 0.0) u.code_freq = CodeFreqW'(word_of(loop_code));
    // The loop engine computes the update under the aiding state of the dump
    u.aid_on = d.aid_on;
    if (loop_corrections && (loop_corrections_all || $urandom_range(0, 2) == 0)) begin
      u.data_corr.valid  = 1'b1;
      u.data_corr.amount = SecIndexW'($urandom_range(0, 3));
    end
    if (loop_corrections && (loop_corrections_all || $urandom_range(0, 2) == 0)
        && cfg[slot_number].pilot.sec_len > 1) begin
      u.pilot_corr.valid = 1'b1;
      u.pilot_corr.amount = SecIndexW'($urandom_range(0, int'(cfg[slot_number].pilot.sec_len) - 1));
    end
    schedule_update(cycle_of(d.index + 64'(loop_send_after), $urandom_range(0, 7)), u);

    // In the host correction test a SEC_CORRECT lands in the same sample as the update
    if (test_name == "sec_correct") begin
      chan_cmd_t c;
      c = '0;
      c.op = CmdSecCorrect;
      c.chan = chan_t'(BankIndex * SlotsPerBank + slot_number);
      c.pilot_corr.valid = 1'b1;
      c.pilot_corr.amount = SecIndexW'($urandom_range(0, int'(cfg[slot_number].pilot.sec_len) - 1));
      schedule_cmd(cycle_of(d.index + 64'(loop_delay) - 1, slot_number) - 3, c);
    end
  endfunction

  // Comparison

  function automatic void compare_dump(epoch_dump_t got, epoch_dump_t exp);
    string tag;
    tag = $sformatf("dump chan %0d index %0d", exp.chan, exp.index);
    check(got.chan == exp.chan, $sformatf("%s: chan %0d", tag, got.chan));
    check(got.gen == exp.gen, $sformatf("%s: gen %0d, expected %0d", tag, got.gen, exp.gen));
    check(got.index == exp.index, $sformatf("%s: index %0d", tag, got.index));
    check(got.epoch == exp.epoch, $sformatf("%s: epoch %0d, expected %0d", tag, got.epoch, exp.epoch
          ));
    check(got.partial == exp.partial, $sformatf("%s: partial %0d", tag, got.partial));
    check(got.record_en == exp.record_en, $sformatf("%s: record enable %0d", tag, got.record_en));
    check(got.data == exp.data, $sformatf(
          "%s: data secondary %h, expected %h", tag, got.data, exp.data));
    check(got.pilot == exp.pilot, $sformatf(
          "%s: pilot secondary %h, expected %h", tag, got.pilot, exp.pilot));
    check(got.aid_on == exp.aid_on && got.aid_freq == exp.aid_freq && got.aid_rate == exp.aid_rate,
          $sformatf("%s: aiding %0d/%h/%h, expected %0d/%h/%h", tag, got.aid_on, got.aid_freq,
                    got.aid_rate, exp.aid_on, exp.aid_freq, exp.aid_rate));
    if (verbose) $display("%s\n  got %h\n  exp %h", tag, got.acc, exp.acc);
    for (int t = 0; t < NumTaps; t++) begin
      check(got.acc[t] == exp.acc[t], $sformatf(
            "%s: tap %0d is (%0d, %0d), expected (%0d, %0d)",
            tag,
            t,
            got.acc[t].i,
            got.acc[t].q,
            exp.acc[t].i,
            exp.acc[t].q
            ));
    end
  endfunction

  function automatic void compare_status(int s, chan_status_t got, chan_status_t exp);
    string tag;
    tag = $sformatf("status slot %0d cycle %0d", s, cycle);
    check(got.aid_on == exp.aid_on, $sformatf("%s: aiding on %0d", tag, got.aid_on));
    check(got.state == exp.state && got.gen == exp.gen && got.start_late == exp.start_late,
          $sformatf(
          "%s: state %0d gen %0d late %0d, expected %0d %0d %0d",
          tag,
          got.state,
          got.gen,
          got.start_late,
          exp.state,
          exp.gen,
          exp.start_late
          ));
    check(got.epoch == exp.epoch && got.chip == exp.chip && got.code_frac == exp.code_frac,
          $sformatf(
          "%s: code %0d/%0d/%h, expected %0d/%0d/%h",
          tag,
          got.epoch,
          got.chip,
          got.code_frac,
          exp.epoch,
          exp.chip,
          exp.code_frac
          ));
    check(got.carr_cycles == exp.carr_cycles && got.carr_phase == exp.carr_phase, $sformatf(
          "%s: carrier %h/%h, expected %h/%h",
          tag,
          got.carr_cycles,
          got.carr_phase,
          exp.carr_cycles,
          exp.carr_phase
          ));
    check(got.carr_freq == exp.carr_freq && got.code_freq == exp.code_freq, $sformatf(
          "%s: freq %h/%h, expected %h/%h",
          tag,
          got.carr_freq,
          got.code_freq,
          exp.carr_freq,
          exp.code_freq
          ));
    check(got.data_sec_index == exp.data_sec_index && got.pilot_sec_index == exp.pilot_sec_index,
          $sformatf(
          "%s: secondary %0d/%0d, expected %0d/%0d",
          tag,
          got.data_sec_index,
          got.pilot_sec_index,
          exp.data_sec_index,
          exp.pilot_sec_index
          ));
  endfunction

  // Cycle loop: model events of the last edge, checks, then inputs for this cycle.
  // A command or update driven in cycle t is registered by the bank in t + 1 and takes
  // effect at the end of that cycle. A pass that reads its slot in cycle r writes back
  // at the end of r + 3, and a command registered in t + 1 discards the passes read in
  // t - 2 to t + 1. The model is stepped in that order, edge by edge.

  bit model_stale;

  function automatic void compare_capture(capture_t got, capture_t exp);
    check(got == exp, $sformatf("capture %p, expected %p", got, exp));
  endfunction

  task automatic model_step();
    bit dump_expected;
    epoch_dump_t exp_dump;
    bit exp_late, exp_start_late;
    bit exp_capture_valid;
    capture_t exp_capture;
    int stale_events;

    // Configuration reads of the last cycle
    if (cfg_rsp.valid) begin
      logic [31:0] expected;
      check(cfg_expected.size() > 0, "configuration answer without a read");
      if (cfg_expected.size() > 0) begin
        expected = cfg_expected.pop_front();
        check(cfg_rsp.rdata == expected, $sformatf(
              "configuration word %h, expected %h", cfg_rsp.rdata, expected));
      end
    end else begin
      check(cfg_rsp.rdata == '0, "configuration answer data without valid");
    end

    // Commands and updates registered by the bank in the last cycle
    exp_capture_valid = 0;
    exp_capture = '0;
    while (cmd_events.size() > 0 && cmd_events[0].at == cycle - 1) begin
      cmd_event_t e;
      int s;
      e = cmd_events.pop_front();
      s = int'(e.cmd.chan[SlotW-1:0]);
      if (e.cmd.chan[ChanW-1:SlotW] == BankW'(BankIndex)) begin
        models[s].command(e.cmd, cfg[s], band_if[cfg[s].band[0]], e.at);
        if (models[s].cmd_capture_answer) begin
          exp_capture_valid = 1;
          exp_capture = models[s].cmd_capture;
        end
      end
    end
    model_stale = 0;
    while (update_events.size() > 0 && update_events[0].at == cycle - 1) begin
      update_event_t e;
      e = update_events.pop_front();
      if (e.update.chan[ChanW-1:SlotW] == BankW'(BankIndex)) begin
        model_stale = models[e.update.chan[SlotW-1:0]].update(e.update, e.at);
      end
    end
    stale_events = int'(model_stale);

    // Pass written back in the last cycle
    dump_expected = 0;
    exp_late = 0;
    exp_start_late = 0;
    while (passes.size() > 0 && passes[0].read + 3 == cycle - 1) begin
      pass_t p;
      chan_model m;
      p = passes.pop_front();
      m = models[p.slot];
      // The bank samples the lock status two cycles after it reads the slot
      m.pass(p.index, p.band, p.meas, lock_history[p.read+2][p.slot], p.read);
      if (lock_history.exists(p.read - 8)) lock_history.delete(p.read - 8);
      if (m.last_pass_processed) begin
        compare_status(p.slot, status[p.slot], m.status());
      end
      if (m.last_shadow_valid) begin
        check(
            shadow[p.slot].running == m.last_shadow.running
              && shadow[p.slot].gen == m.last_shadow.gen
              && shadow[p.slot].lock_status == m.last_shadow.lock_status,
            $sformatf("shadow slot %0d running/gen/lock", p.slot));
        if (m.last_shadow.running) begin
          check(shadow[p.slot] == m.last_shadow, $sformatf(
                "shadow slot %0d is %p, expected %p", p.slot, shadow[p.slot], m.last_shadow));
        end
      end
      if (m.last_pass_dumped) begin
        dump_expected = 1;
        exp_dump = m.dumps.pop_front();
        if (closed_loop[p.slot]) loop_update(p.slot, exp_dump);
      end
      if (m.last_pass_host_taken) host_taken.push_back(longint'(p.index));
      if (m.last_pass_dumped) epoch_ends.push_back(longint'(p.index));
      exp_late = m.last_pass_late_update;
      exp_start_late = m.last_pass_late_start;
      stale_events += int'(m.last_pass_dropped);
      if (m.last_pass_capture) begin
        check(!exp_capture_valid, "two captures expected in one cycle");
        exp_capture_valid = 1;
        exp_capture = m.last_capture;
      end
      // The total frequency moves by the total rate only, except when an aiding
      // command moves the aiding term
      if (check_continuity && m.last_pass_processed) begin
        logic signed [CarrFreqW-1:0] now;
        longint step;
        now  = status[p.slot].carr_freq;
        step = longint'(now) - longint'(last_freq[p.slot]);
        if (step < 0) step = -step;
        if (last_freq_valid[p.slot] && !m.last_pass_moved && !m.last_pass_updated) begin
          check(step <= max_freq_step, $sformatf(
                "slot %0d total frequency stepped by %0d at sample %0d", p.slot, step, p.index));
        end
        last_freq[p.slot] = now;
        last_freq_valid[p.slot] = 1;
      end
    end

    check(dump_valid == dump_expected, $sformatf(
          "dump valid %0d, expected %0d", dump_valid, dump_expected));
    if (dump_valid && dump_expected) begin
      compare_dump(dump, exp_dump);
      if (verbose) begin
        $display("%0d: dump chan %0d gen %0d index %0d epoch %0d partial %0d", cycle, dump.chan,
                 dump.gen, dump.index, dump.epoch, dump.partial);
      end
      if (constant_samples) begin
        check(
            exp_dump.acc[TapDataVe].i == 24'sh7FFFFF && exp_dump.acc[TapPilotVe].i == 24'sh800000
              && exp_dump.acc[TapDataVe].q != 24'sh7FFFFF,
            "scenario did not saturate the data I and pilot I taps only");
      end
      dumps_seen++;
      dumps_per_chan[exp_dump.chan[SlotW-1:0]]++;
      last_dump_index[dump.chan[SlotW-1:0]] = dump.index;
      last_dump_epoch[dump.chan[SlotW-1:0]] = dump.epoch;
    end
    // A second stale update in one cycle is reported in a later cycle
    stale_owed += stale_events;
    if (stale_events > 1) stale_doubles++;
    check(update_stale == (stale_owed != 0), $sformatf(
          "stale update pulse %0d, expected %0d", update_stale, stale_owed != 0));
    if (stale_owed != 0) stale_owed--;
    check(capture_valid == exp_capture_valid, $sformatf(
          "capture valid %0d, expected %0d", capture_valid, exp_capture_valid));
    if (capture_valid && exp_capture_valid) begin
      compare_capture(capture, exp_capture);
      // A capture goes with the dump of the sample before it
      if (capture.running) begin
        check(dump_valid && dump.chan == capture.chan
                && capture.index == last_dump_index[capture.chan[SlotW-1:0]] + 1
                && capture.epoch == last_dump_epoch[capture.chan[SlotW-1:0]] + 1'b1, $sformatf(
              "capture of sample %0d without the dump of the sample before", capture.index));
      end
      if (exp_capture.running) captures_seen++;
      else capture_refusals++;
    end
    check(update_late == exp_late, $sformatf("late update pulse %0d", update_late));
    check(start_late == exp_start_late, $sformatf("late start pulse %0d", start_late));
    late_pulses += int'(update_late);
    stale_pulses += int'(update_stale);
    start_late_pulses += int'(start_late);
  endtask

  // Inputs of this cycle
  task automatic drive_inputs();
    longint bus_cycle;
    cmd_valid = 1'b0;
    update_valid = 1'b0;
    cram_gnt = 1'b0;

    // Configuration port, one access per cycle; a read answers in the next cycle
    cfg_req = '0;
    if (cfg_accesses.size() > 0) begin
      cfg_access_t a;
      a = cfg_accesses.pop_front();
      cfg_req = a.req;
      if (!a.req.write && a.req.chan[ChanW-1:SlotW] == BankW'(BankIndex)) begin
        cfg_expected.push_back(a.expected);
      end
    end
    cram_rvalid = 1'b0;

    // Sample bus
    bus_cycle = cycle - FirstBusCycle;
    if (bus_cycle >= 0) begin
      if (bus_cycle % 8 == 0) begin
        bus.valid = 1'b1;
        bus.index = index_base + sample_index_t'(bus_cycle / 8);
        for (int b = 0; b < MaxBands; b++) begin
          bus.band[b].i = constant_samples ? 4'sd7 : 4'($urandom_range(0, 15));
          bus.band[b].q = constant_samples ? 4'sd7 : 4'($urandom_range(0, 15));
        end
        meas_latch = meas_period != 0 && (bus_cycle / 8) % longint'(meas_period) == 5;
        for (int s = 0; s < SlotsPerBank; s++) lock_status[s] = 16'($urandom());
      end
      slot = SlotW'(bus_cycle % 8);
      // Slots cut off by an early strobe, and a whole sample lost, are skipped
      slot_valid = !(skip_period != 0 && (bus_cycle / 8) % longint'(skip_period) == 3
                     && bus_cycle % 8 >= 4)
                && !(skip_period != 0 && (bus_cycle / 8) % longint'(2 * skip_period + 1) == 7);
      if (slot_valid) begin
        pass_t p;
        p.read  = cycle + 1;
        p.slot  = int'(slot);
        p.index = bus.index;
        p.band  = bus.band;
        p.meas  = meas_latch;
        passes.push_back(p);
      end
    end else begin
      bus = '0;
      slot = '0;
      slot_valid = 1'b0;
      meas_latch = 1'b0;
    end

    lock_history[cycle] = lock_status;

    // Commands and updates due now, one of each per cycle
    for (int i = 0; i < actions.size(); i++) begin
      if (actions[i].cycle <= cycle) begin
        if (!actions[i].is_update && !cmd_valid) begin
          cmd_event_t e;
          cmd_valid = 1'b1;
          cmd = actions[i].cmd;
          e.at = cycle + 1;
          e.cmd = cmd;
          cmd_events.push_back(e);
          actions.delete(i);
          i--;
        end else if (actions[i].is_update && !update_valid && cycle - last_update_cycle >= 4) begin
          update_event_t e;
          update_valid = 1'b1;
          update = actions[i].update;
          last_update_cycle = cycle;
          updates_sent++;
          e.at = cycle + 1;
          e.update = update;
          update_events.push_back(e);
          actions.delete(i);
          i--;
        end
      end
    end

    // Code RAM: random grant delay, or a fixed one of a loaded code RAM, and fixed latency
    if (cram_req) cram_waited++;
    if (cram_req && (cram_grant_wait == 0 ? $urandom_range(0, 2) == 0
                                          : cram_waited > cram_grant_wait)) begin
      response_t r;
      cram_waited = 0;
      cram_gnt = 1'b1;
      r.cycle = cycle + longint'(CramLatency);
      r.data.data = cram_mem[cram_read.addr];
      r.data.tag = cram_read.tag;
      responses.push_back(r);
    end
    if (responses.size() > 0 && responses[0].cycle == cycle) begin
      response_t r;
      r = responses.pop_front();
      cram_rvalid = 1'b1;
      cram_rdata = r.data;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "lfsr_ca";
    verbose = $test$plusargs("verbose");
    for (int s = 0; s < SlotsPerBank; s++) begin
      models[s] = new(chan_t'(BankIndex * SlotsPerBank + s));
      closed_loop[s] = 0;
      dumps_per_chan[s] = 0;
    end
    for (int w = 0; w < int'(CramWords); w++) cram_mem[w] = $urandom();
    bus = '0;
    slot = '0;
    slot_valid = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    update_valid = 1'b0;
    update = '0;
    meas_latch = 1'b0;
    lock_status = '0;
    cram_gnt = 1'b0;
    cram_rvalid = 1'b0;
    cram_rdata = '0;
    cfg_req = '0;
    watchdog_cycles = 0;
    setup_test();
    queue_config();
    watchdog_cycles = cycle_of(index_base + run_samples, 0) + WatchdogMargin;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (cycle < watchdog_cycles - WatchdogMargin) begin
      @(negedge clk);
      model_step();
      drive_inputs();
    end

    for (int s = 0; s < SlotsPerBank; s++) begin
      check(expect_dumps[s] == AnyCount || dumps_per_chan[s] == expect_dumps[s], $sformatf(
            "slot %0d made %0d dumps, scenario %0d", s, dumps_per_chan[s], expect_dumps[s]));
      if (models[s].state == 2 || models[s].dumps.size() > 0) begin
        check(dumps_per_chan[s] >= min_dumps, $sformatf(
              "slot %0d made %0d dumps", s, dumps_per_chan[s]));
      end
    end
    begin
      int late, stale, starts, applied, doubles;
      late   = 0;
      stale  = 0;
      starts = 0;
      for (int s = 0; s < SlotsPerBank; s++) begin
        late += models[s].late_updates;
        stale += models[s].stale_updates;
        starts += models[s].late_starts;
      end
      applied = 0;
      doubles = 0;
      for (int s = 0; s < SlotsPerBank; s++) begin
        applied += models[s].applied_updates;
        doubles += models[s].two_steps;
      end
      check(expect_late == AnyCount || late == expect_late, $sformatf(
            "model saw %0d late updates, scenario %0d", late, expect_late));
      check(expect_stale == AnyCount || stale == expect_stale, $sformatf(
            "model saw %0d stale updates, scenario %0d", stale, expect_stale));
      check(starts == expect_late_starts, $sformatf(
            "model saw %0d late starts, scenario %0d", starts, expect_late_starts));
      if (expect_applied == AllSent) expect_applied = updates_sent;
      check(expect_applied == AnyCount || applied == expect_applied, $sformatf(
            "model applied %0d updates, scenario %0d", applied, expect_applied));
      check(!expect_two_steps || doubles > 100, $sformatf("%0d double steps", doubles));
      check(late == late_pulses, $sformatf("late updates %0d, model %0d", late_pulses, late));
      check(stale == stale_pulses, $sformatf("stale updates %0d, model %0d", stale_pulses, stale));
      check(starts == start_late_pulses, $sformatf(
            "late starts %0d, model %0d", start_late_pulses, starts));
      $display("%s: %0d dumps, %0d updates sent, %0d late, %0d stale, %0d late starts", test_name,
               dumps_seen, updates_sent, late_pulses, stale_pulses, start_late_pulses);
    end
    begin
      int taken, dropped;
      taken   = 0;
      dropped = 0;
      for (int s = 0; s < SlotsPerBank; s++) begin
        taken += models[s].aid_taken;
        dropped += models[s].dropped_updates;
      end
      check(expect_aid == AnyCount || taken == expect_aid, $sformatf(
            "model took %0d aiding commands, scenario %0d", taken, expect_aid));
      check(expect_dropped == AnyCount || dropped == expect_dropped
              || (expect_dropped == AtLeastOne && dropped > 0), $sformatf(
            "model dropped %0d updates by aiding state, scenario %0d", dropped, expect_dropped));
      check(stale_doubles == expect_stale_doubles, $sformatf(
            "%0d cycles with two stale updates, scenario %0d", stale_doubles, expect_stale_doubles));
      check(captures_seen == expect_captures && capture_refusals == expect_refusals, $sformatf(
            "%0d captures and %0d refusals, scenario %0d and %0d", captures_seen, capture_refusals,
            expect_captures, expect_refusals));
      $display("%s: %0d aiding commands taken, %0d updates dropped by aiding state, %0d captures, %0d refusals",
               test_name, taken, dropped, captures_seen, capture_refusals);
    end
    check(dumps_seen > 0, "no dumps");
    if (edge_corrections) begin
      int hits[EdgeSamples];
      foreach (hits[k]) hits[k] = 0;
      foreach (host_taken[i]) begin
        foreach (epoch_ends[j]) begin
          if (epoch_ends[j] >= host_taken[i]) begin
            if (epoch_ends[j] - host_taken[i] < EdgeSamples) hits[epoch_ends[j]-host_taken[i]]++;
            break;
          end
        end
      end
      foreach (hits[k]) begin
        check(hits[k] == 1, $sformatf("%0d host corrections taken %0d samples before an epoch end",
                                      hits[k], k));
      end
    end
    check(cfg_accesses.size() == 0 && cfg_expected.size() == 0, "configuration reads unanswered");
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

  // Cycle watchdog, armed once the scenario knows its length
  always @(posedge clk) begin
    if (watchdog_cycles > 0 && cycle > watchdog_cycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", watchdog_cycles);
    end
  end

endmodule
