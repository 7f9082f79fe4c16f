// Check counting, AXI4-Lite master and AXI4 memory model

class lgn_checker;
  int unsigned checks;
  int unsigned errors;

  function new();
    checks = 0;
    errors = 0;
  endfunction

  function void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endfunction

  function void fail(string what);
    check(0, what);
  endfunction

  function void report();
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else begin
      $display("%0d of %0d checks failed", errors, checks);
      $display("TEST FAILED");
    end
  endfunction
endclass

typedef enum logic [1:0] {
  AxiOkay   = 2'd0,
  AxiExOkay = 2'd1,
  AxiSlvErr = 2'd2,
  AxiDecErr = 2'd3
} lgn_axi_resp_e;

// One outstanding read and one outstanding write; AW and W go out with their own delays
class lgn_axil_master;
  virtual lgn_axil_if vif;
  lgn_rng rng;
  lgn_checker results;
  int unsigned max_delay;
  bit write_busy;
  bit read_busy;
  int unsigned writes;
  int unsigned reads;

  function new(virtual lgn_axil_if vif, lgn_rng rng, lgn_checker results);
    this.vif = vif;
    this.rng = rng;
    this.results = results;
    max_delay = 3;
    write_busy = 0;
    read_busy = 0;
    writes = 0;
    reads = 0;
  endfunction

  function void idle();
    vif.awvalid = 0;
    vif.awaddr  = '0;
    vif.awprot  = '0;
    vif.wvalid  = 0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.bready  = 0;
    vif.arvalid = 0;
    vif.araddr  = '0;
    vif.arprot  = '0;
    vif.rready  = 0;
    write_busy  = 0;
    read_busy   = 0;
  endfunction

  task automatic pause();
    int unsigned cycles;
    cycles = (max_delay == 0) ? 0 : rng.range(0, max_delay);
    repeat (cycles) @(posedge vif.clk);
  endtask

  task automatic send_address(logic [19:0] addr);
    pause();
    vif.awaddr  <= addr;
    vif.awprot  <= 3'b000;
    vif.awvalid <= 1;
    do @(posedge vif.clk); while (!vif.awready);
    vif.awvalid <= 0;
  endtask

  task automatic send_data(logic [31:0] data);
    pause();
    vif.wdata  <= data;
    vif.wstrb  <= 4'hF;
    vif.wvalid <= 1;
    do @(posedge vif.clk); while (!vif.wready);
    vif.wvalid <= 0;
  endtask

  task automatic write(logic [19:0] addr, logic [31:0] data, output logic [1:0] resp);
    while (write_busy) @(posedge vif.clk);
    write_busy = 1;
    fork
      send_address(addr);
      send_data(data);
    join
    pause();
    vif.bready <= 1;
    do @(posedge vif.clk); while (!vif.bvalid);
    resp = vif.bresp;
    vif.bready <= 0;
    writes++;
    write_busy = 0;
  endtask

  task automatic read(logic [19:0] addr, output logic [31:0] data, output logic [1:0] resp);
    while (read_busy) @(posedge vif.clk);
    read_busy = 1;
    pause();
    vif.araddr  <= addr;
    vif.arprot  <= 3'b000;
    vif.arvalid <= 1;
    do @(posedge vif.clk); while (!vif.arready);
    vif.arvalid <= 0;
    pause();
    vif.rready <= 1;
    do @(posedge vif.clk); while (!vif.rvalid);
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 0;
    reads++;
    read_busy = 0;
  endtask

  task automatic write_ok(logic [19:0] addr, logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, resp);
    results.check(resp == AxiOkay, $sformatf("write 0x%05h answered %0d", addr, resp));
  endtask

  task automatic read_ok(logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    results.check(resp == AxiOkay, $sformatf("read 0x%05h answered %0d", addr, resp));
  endtask

  task automatic read_expect(logic [19:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    read_ok(addr, data);
    results.check(
        (data & mask) == (expected & mask), $sformatf(
        "read 0x%05h gave 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data, expected, mask));
  endtask

  task automatic write_list(const ref lgn_reg_write_t writes[$]);
    foreach (writes[k]) write_ok(writes[k].addr, writes[k].data);
  endtask
endclass

// Memory behind the record master: random AW and W backpressure, in-order
// responses after a random latency, and error responses on chosen addresses
class lgn_axi_mem;
  virtual lgn_axi_if vif;
  lgn_rng rng;
  lgn_checker results;
  logic [63:0] mem[longint unsigned];
  lgn_axi_resp_e error_at[longint unsigned];
  int unsigned ready_percent;
  int unsigned max_latency;
  int unsigned bursts;

  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    int unsigned beats;
  } burst_t;
  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
    longint due;
  } response_t;

  burst_t address_queue[$];
  response_t response_queue[$];
  longint cycle;

  function new(virtual lgn_axi_if vif, lgn_rng rng, lgn_checker results);
    this.vif = vif;
    this.rng = rng;
    this.results = results;
    ready_percent = 60;
    max_latency = 40;
    bursts = 0;
    cycle = 0;
  endfunction

  function void idle();
    vif.awready = 0;
    vif.wready = 0;
    vif.bvalid = 0;
    vif.bid = '0;
    vif.bresp = '0;
    address_queue.delete();
    response_queue.delete();
  endfunction

  task automatic run();
    idle();
    fork
      count_cycles();
      take_addresses();
      take_data();
      respond();
    join_none
  endtask

  task automatic count_cycles();
    forever begin
      @(posedge vif.clk);
      cycle++;
    end
  endtask

  task automatic take_addresses();
    burst_t b;
    forever begin
      vif.awready <= rng.range(0, 99) < int'(ready_percent);
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        address_queue.delete();
        continue;
      end
      if (vif.awvalid && vif.awready) begin
        b.id = vif.awid;
        b.addr = vif.awaddr;
        b.beats = int'(vif.awlen) + 1;
        results.check(vif.awburst == 2'b01, $sformatf("burst type %0d is not INCR", vif.awburst));
        results.check(vif.awsize == 3'd3, $sformatf("burst size %0d is not 8 bytes", vif.awsize));
        results.check((b.addr & 40'hFFF) + 8 * b.beats <= 40'h1000, $sformatf(
                      "burst at 0x%010h of %0d beats crosses 4 KB", b.addr, b.beats));
        address_queue.push_back(b);
      end
    end
  endtask

  task automatic take_data();
    int unsigned beat;
    lgn_axi_resp_e resp;
    response_t r;
    beat = 0;
    resp = AxiOkay;
    forever begin
      // W is offered only behind a taken address, which AXI allows
      vif.wready <= address_queue.size() > 0 && rng.range(0, 99) < int'(ready_percent);
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        beat = 0;
        continue;
      end
      if (vif.wvalid && vif.wready) begin
        burst_t b;
        longint unsigned address;
        b = address_queue[0];
        address = longint'(b.addr) + 8 * beat;
        if (error_at.exists(address & ~64'h7F)) resp = error_at[address&~64'h7F];
        if (resp == AxiOkay) begin
          logic [63:0] word;
          word = mem.exists(address >> 3) ? mem[address>>3] : '0;
          for (int k = 0; k < 8; k++) if (vif.wstrb[k]) word[8*k+:8] = vif.wdata[8*k+:8];
          mem[address>>3] = word;
        end
        results.check(vif.wlast == (beat == b.beats - 1), $sformatf(
                      "wlast %0b on beat %0d of %0d", vif.wlast, beat, b.beats));
        beat++;
        if (beat == b.beats) begin
          r.id   = b.id;
          r.resp = resp;
          r.due  = cycle + rng.range(1, int'(max_latency));
          response_queue.push_back(r);
          void'(address_queue.pop_front());
          beat = 0;
          resp = AxiOkay;
          bursts++;
        end
      end
    end
  endtask

  task automatic respond();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.bvalid <= 0;
        response_queue.delete();
        continue;
      end
      if (vif.bvalid && vif.bready) begin
        void'(response_queue.pop_front());
        vif.bvalid <= 0;
      end else if (!vif.bvalid && response_queue.size() > 0 && response_queue[0].due <= cycle) begin
        vif.bvalid <= 1;
        vif.bid <= response_queue[0].id;
        vif.bresp <= response_queue[0].resp;
      end
    end
  endtask
endclass
