// Testbench of the compact build, lgn_gnss_compact_top
module tb_compact_build;
  import lgn_pkg::*;
  import lgn_dv_pkg::*;
  import lgn_dv_compact_pkg::*;

  localparam int unsigned NumChannels = 24;
  localparam longint ModelLag = 256;
  localparam real IfL1 = 0.0416;
  localparam real NoiseSigma = 1.0;
  localparam real QuantScale = 2.0;

  logic clk;
  logic rst_n;
  logic strobe;
  logic signed [3:0] l1_i, l1_q;
  logic irq;

  lgn_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lgn_gnss_compact_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sample_strobe_i(strobe),
      .l1_i_i         (l1_i),
      .l1_q_i         (l1_q),
      .s_apb_paddr_i  (apb.paddr),
      .s_apb_psel_i   (apb.psel),
      .s_apb_penable_i(apb.penable),
      .s_apb_pwrite_i (apb.pwrite),
      .s_apb_pwdata_i (apb.pwdata),
      .s_apb_pstrb_i  (apb.pstrb),
      .s_apb_pprot_i  (apb.pprot),
      .s_apb_pready_o (apb.pready),
      .s_apb_prdata_o (apb.prdata),
      .s_apb_pslverr_o(apb.pslverr),
      .irq_o          (irq)
  );

  // The benches of one top share a Verilator model, in which +BENCH names the
  // one that runs. The others keep their clock stopped and start no test.
  function automatic bit bench_selected();
    string name;
    return !$value$plusargs("BENCH=%s", name) || name == "tb_compact_build";
  endfunction
  bit selected = bench_selected();

  longint cycle;
  lgn_dv_clock #(
      .DefaultWatchdog(4_000_000),
      .Bench("tb_compact_build")
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // Nothing is offered or accepted in reset
  always @(posedge clk)
    if (!rst_n && cycle > 0)
      a_quiet_in_reset : assert (apb.pready !== 1'b1 && irq !== 1'b1)
      else $error("pready or irq_o high in reset");

  // Environment
  lgn_checker results;
  lgn_rng rng;
  lgn_front_end front_end;
  lgn_cram_shadow cram;
  lgn_cond_model conditioning;
  lgn_chan_model models[NumChannels];
  lgn_apb_master host;
  gen_t generation[NumChannels];
  longint if_word;

  // Strobe, front end and the model feed behind it
  bit strobes_on;
  longint raw_count;
  longint model_count;
  longint index_offset;

  initial begin
    strobe = 0;
    l1_i = '0;
    l1_q = '0;
  end

  task automatic strobe_loop();
    logic signed [3:0] in_i[LgnNumBands];
    logic signed [3:0] in_q[LgnNumBands];
    forever begin
      if (!strobes_on) begin
        @(posedge clk);
        strobe <= 0;
        continue;
      end
      front_end.next(in_i, in_q);
      strobe <= 1;
      l1_i <= in_i[0];
      l1_q <= in_q[0];
      raw_count = front_end.count;
      @(posedge clk);
      strobe <= 0;
      repeat (7) @(posedge clk);
      feed_models(raw_count - ModelLag);
    end
  endtask

  function automatic void feed_models(longint upto);
    logic signed [3:0] in_i[LgnNumBands];
    logic signed [3:0] in_q[LgnNumBands];
    while (model_count < upto) begin
      conditioning.step(front_end.hist_i[0][model_count], front_end.hist_q[0][model_count], in_i[0],
                        in_q[0]);
      in_i[1] = 0;
      in_q[1] = 0;
      foreach (models[c]) models[c].process(model_count - index_offset, in_i, in_q);
      model_count++;
    end
  endfunction

  // Reset and bring-up
  task automatic apply_reset(int cycles = 10);
    rst_n <= 0;
    host.idle();
    repeat (cycles) @(posedge clk);
    rst_n <= 1;
  endtask

  function automatic void reset_models();
    conditioning = new();
    foreach (models[c]) begin
      models[c] = new(c, cram);
      models[c].if_word[0] = if_word;
      models[c].if_word[1] = 0;
      generation[c] = 0;
    end
  endfunction

  task automatic bring_up();
    apply_reset();
    repeat (3) @(posedge clk);
    index_offset = front_end.count;
    raw_count = front_end.count;
    model_count = front_end.count;
    front_end.band[0].noise_sigma = NoiseSigma;
    front_end.band[0].scale = QuantScale;
    if_word = lgn_band_info::word48(IfL1);
    reset_models();
    host.write_ok(20'h030, if_word[31:0]);
    host.write_ok(20'h034, {16'd0, if_word[47:32]});
    strobes_on = 1;
  endtask

  function automatic real amplitude_for(real cn0_dbhz);
    return NoiseSigma * $sqrt(2.0 * $pow(10.0, cn0_dbhz / 10.0) / LgnSampleRate);
  endfunction

  function automatic lgn_signal add_signal(string name, lgn_code code, real doppler_hz,
                                           real code_phase, real cn0_dbhz);
    lgn_signal s;
    s = lgn_scenario::make_signal(name, 0, code, null, IfL1, doppler_hz, code_phase,
                                  amplitude_for(cn0_dbhz));
    s.carrier_phase = rng.uniform();
    front_end.band[0].signals.push_back(s);
    return s;
  endfunction

  function automatic longint future_index(longint margin);
    return raw_count - index_offset + margin;
  endfunction

  task automatic wait_samples(longint count);
    longint target;
    target = raw_count + count;
    while (raw_count < target) @(posedge clk);
  endtask

  task automatic wait_index(longint index);
    while (raw_count - index_offset < index) @(posedge clk);
  endtask

  // Start a channel that follows `s`; the model arms on the sample of the write
  task automatic start_channel(lgn_chan_setup setup);
    lgn_reg_write_t writes[$];
    lgn_model_action action;
    int c;
    c = setup.chan;
    setup.config_writes(writes);
    setup.start_writes(writes);
    host.write_list(writes);
    generation[c] = generation[c] + 1;
    host.write_ok(setup.base() + 20'h88, 32'h1);
    feed_models(raw_count - ModelLag);
    models[c].arm(setup, generation[c]);
  endtask

  `include "compact_tests.svh"

  initial begin
    string test;
    longint unsigned seed;
    wait (selected);
    if (!$value$plusargs("TEST=%s", test)) test = "compact_apb";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    results = new();
    rng = new(seed * 64'h9E37_79B9_7F4A_7C15 + 23);
    front_end = new(seed + 307);
    cram = new();
    host = new(apb, rng, results);
    if_word = 0;
    reset_models();
    strobes_on = 0;
    raw_count = 0;
    model_count = 0;
    index_offset = 0;
    rst_n = 0;
    host.idle();
    fork
      strobe_loop();
    join_none
    $display("running %s", test);
    run_test(test);
    $display("APB writes %0d, reads %0d, longest answer %0d cycles after setup", host.writes,
             host.reads, host.longest);
    results.report();
    $finish;
  end
endmodule
