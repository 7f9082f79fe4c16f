// Code RAM test: random bank and acquisition reads against host reads and
// writes, with a round-robin and latency model and a reset in mid-traffic
module tb_code_ram;
  import lgn_pkg::*;

  localparam int unsigned NumBanks = 8;
  localparam int unsigned NumPorts = NumBanks + 2;
  localparam int unsigned AcqPort = NumBanks;
  localparam int unsigned HostPort = NumBanks + 1;
  localparam int unsigned Latency = 3;
  localparam int unsigned Cycles = 30000;
  localparam int unsigned ResetAt = 12000;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = !clk;

  logic [NumBanks-1:0] bank_req, bank_gnt, bank_rvalid;
  cram_read_t [NumBanks-1:0] bank_read;
  cram_rdata_t rdata;
  logic acq_req, acq_gnt, acq_rvalid;
  cram_read_t acq_read;
  reg_req_t   host_req;
  reg_rsp_t   host_rsp;

  lgn_code_ram #(
      .NumBanks(NumBanks)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .bank_req_i(bank_req),
      .bank_read_i(bank_read),
      .bank_gnt_o(bank_gnt),
      .bank_rvalid_o(bank_rvalid),
      .bank_rdata_o(rdata),
      .acq_req_i(acq_req),
      .acq_read_i(acq_read),
      .acq_gnt_o(acq_gnt),
      .acq_rvalid_o(acq_rvalid),
      .reg_req_i(host_req),
      .reg_rsp_o(host_rsp)
  );

  // Expected completions, keyed by the cycle they must appear in
  typedef struct {
    int unsigned port;
    logic [CramAddrW-1:0] addr;
    logic [CramTagW-1:0] tag;
    logic known;
    logic [CramDataW-1:0] data;
    logic write;
    logic error;
  } completion_t;

  completion_t due[longint unsigned][$];
  logic [CramDataW-1:0] model[int unsigned];
  int unsigned hot[32];
  int unsigned checks = 0, errors = 0;
  longint unsigned cycle = 0;
  int unsigned last_port;
  logic host_pending, host_granted;
  int unsigned reads_checked = 0, writes_done = 0, old_new_hits = 0;

  function automatic int unsigned pick_word();
    return ($urandom_range(4) != 0) ? hot[$urandom_range(31)] : $urandom_range(2 ** CramAddrW - 1);
  endfunction

  function automatic logic host_in_window(logic [RegAddrW-1:0] addr);
    return addr[19:16] == 4'h4 && addr[1:0] == 2'b00;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Requesters, driven on the falling edge
  logic [NumPorts-1:0] granted_seen;
  logic host_done_seen;
  int unsigned load;

  always @(negedge clk) begin
    if (!rst_n) begin
      bank_req <= '0;
      acq_req  <= 0;
      host_req <= '0;
    end else begin
      // Phases of load: light, saturated, light
      load = (cycle % 6000 < 2000) ? 1 : 6;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (!bank_req[bank] || granted_seen[bank]) begin
          bank_req[bank]  <= ($urandom_range(9) < load);
          bank_read[bank] <= '{addr: CramAddrW'(pick_word()), tag: CramTagW'($urandom())};
        end
      end
      if (!acq_req || granted_seen[AcqPort]) begin
        acq_req  <= ($urandom_range(9) < load);
        acq_read <= '{addr: CramAddrW'(pick_word()), tag: CramTagW'($urandom())};
      end
      if (!host_req.valid || host_done_seen) begin
        host_req.valid <= ($urandom_range(3) != 0);
        host_req.write <= ($urandom_range(1) == 0);
        host_req.wdata <= $urandom();
        case ($urandom_range(
            19
        ))
          0: host_req.addr <= 20'h50000 | RegAddrW'(4 * $urandom_range(100));
          1: host_req.addr <= 20'h40000 | RegAddrW'(4 * pick_word() + 2);
          default: host_req.addr <= 20'h40000 | RegAddrW'(4 * pick_word());
        endcase
      end
    end
  end

  // Model and checks on the rising edge, before the design updates
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Cycles + 1000) $fatal(1, "watchdog: test did not finish");
    granted_seen   <= '0;
    host_done_seen <= 0;

    if (!rst_n) begin
      due.delete();
      model.delete();
      last_port = NumPorts - 1;
      host_pending = 0;
      host_granted = 0;
    end else begin
      logic [NumPorts-1:0] req, gnt;
      int unsigned expected_port;
      logic any;

      // Host request as the arbiter must see it
      if (host_req.valid && !host_pending) begin
        host_pending = 1;
        host_granted = 0;
        if (!host_in_window(host_req.addr)) begin
          due[cycle+1].push_back('{port: HostPort, addr: 0, tag: 0, known: 1, data: 0,
                                 write: 0, error: 1});
          host_granted = 1;
        end
      end
      req = {host_pending && !host_granted, acq_req, bank_req};
      gnt = {1'b0, acq_gnt, bank_gnt};

      // Round robin
      any = |req;
      expected_port = last_port;
      for (int unsigned step = 1; step <= NumPorts; step++) begin
        int unsigned port;
        port = (last_port + step) % NumPorts;
        if (req[port]) begin
          expected_port = port;
          break;
        end
      end
      checks++;
      if (any && expected_port != HostPort && gnt != (NumPorts'(1) << expected_port))
        fail($sformatf("grant %b, expected port %0d", gnt, expected_port));
      else if ((!any || expected_port == HostPort) && gnt != '0)
        fail($sformatf("grant %b, expected none", gnt));

      // Granted access enters the pipeline
      if (any) begin
        completion_t entry;
        last_port = expected_port;
        granted_seen[expected_port] <= 1;
        entry.port  = expected_port;
        entry.write = 0;
        entry.error = 0;
        if (expected_port == HostPort) begin
          entry.addr = host_req.addr[CramAddrW+1:2];
          entry.tag = 0;
          entry.write = host_req.write;
          host_granted = 1;
        end else if (expected_port == AcqPort) begin
          entry.addr = acq_read.addr;
          entry.tag  = acq_read.tag;
        end else begin
          entry.addr = bank_read[expected_port].addr;
          entry.tag  = bank_read[expected_port].tag;
        end
        if (entry.write) begin
          // A host write changes the word for every access granted later
          model[entry.addr] = host_req.wdata;
          entry.known = 1;
          entry.data = 0;
          writes_done++;
        end else begin
          entry.known = model.exists(entry.addr);
          entry.data  = entry.known ? model[entry.addr] : '0;
        end
        due[cycle+Latency].push_back(entry);
      end

      // Completions due in this cycle
      begin
        logic [NumPorts-1:0] expected_valid;
        completion_t read_entry, host_entry;
        logic have_read, have_host;
        expected_valid = '0;
        have_read = 0;
        have_host = 0;
        if (due.exists(cycle)) begin
          for (int i = 0; i < due[cycle].size(); i++) begin
            if (due[cycle][i].port == HostPort) begin
              host_entry = due[cycle][i];
              have_host  = 1;
            end else begin
              read_entry = due[cycle][i];
              have_read = 1;
              expected_valid[read_entry.port] = 1;
            end
          end
          due.delete(cycle);
        end
        checks++;
        if ({acq_rvalid, bank_rvalid} !== expected_valid[NumBanks:0])
          fail($sformatf(
               "rvalid %b, expected %b", {acq_rvalid, bank_rvalid}, expected_valid[NumBanks:0]));
        if (have_read) begin
          checks++;
          if (rdata.tag !== read_entry.tag)
            fail($sformatf("tag %h, expected %h", rdata.tag, read_entry.tag));
          if (read_entry.known) begin
            checks++;
            reads_checked++;
            if (rdata.data !== read_entry.data)
              fail($sformatf(
                   "port %0d word %0d: data %h, expected %h",
                   read_entry.port,
                   read_entry.addr,
                   rdata.data,
                   read_entry.data
                   ));
          end
        end
        checks++;
        if (host_rsp.ready !== have_host)
          fail($sformatf("rsp.ready %b, expected %b", host_rsp.ready, have_host));
        if (have_host) begin
          checks++;
          if (host_rsp.error !== host_entry.error)
            fail($sformatf("rsp.error %b, expected %b", host_rsp.error, host_entry.error));
          if (host_entry.known && !host_entry.error && host_rsp.rdata !== host_entry.data)
            fail($sformatf(
                 "host word %0d: rdata %h, expected %h",
                 host_entry.addr,
                 host_rsp.rdata,
                 host_entry.data
                 ));
          host_pending = 0;
          host_done_seen <= 1;
        end
      end
    end
  end

  initial begin
    foreach (hot[i]) hot[i] = $urandom_range(2 ** CramAddrW - 1);
    hot[0] = 0;
    hot[1] = 2 ** CramAddrW - 1;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1;
    wait (cycle == ResetAt);
    @(negedge clk) rst_n = 0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1;
    wait (cycle == Cycles);
    checks++;
    if (reads_checked < 1000 || writes_done < 1000)
      fail($sformatf("too little traffic: %0d reads, %0d writes", reads_checked, writes_done));
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
