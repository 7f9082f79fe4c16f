// Unit testbench of lgn_regs_axil: AXI4-Lite master, unit responders and a register model
`timescale 1ns / 1ps

module tb_regs_axil #(
    parameter int unsigned NumChannels = 64,
    parameter int unsigned NumBands = 2,
    parameter bit HasDma = 1'b1,
    parameter bit HasAiding = 1'b1,
    parameter bit HasNotch = 1'b1,
    parameter bit HasAcq = 1'b0
);

  import lgn_pkg::*;
  import lgn_host_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam logic [31:0] ExpBuild = (32'(HasNotch) << 18) | (32'(HasAiding) << 17) |
      (32'(HasDma) << 16) | (32'(NumBands) << 8) | 32'(NumChannels);

  typedef enum int {
    ExpectUnit,
    ExpectGlobal,
    ExpectError
  } expect_kind_e;

  typedef struct {
    logic write;
    logic [19:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    expect_kind_e kind;
    int port;
    logic error;
    logic [31:0] rdata;
    logic check_data;
    longint index_low;
  } txn_t;

  typedef struct {
    int port;
    logic write;
    logic [19:0] addr;
    logic [31:0] wdata;
  } unit_access_t;

  logic clk = 1'b0;
  logic rst_n;
  logic releasing = 1'b0;

  logic [19:0] awaddr, araddr;
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;
  reg_req_t [NumRegPorts-1:0] unit_req;
  reg_rsp_t [NumRegPorts-1:0] unit_rsp;
  logic [NumIrq-1:0] irq_event, irq_drive;
  logic [NumCounters-1:0][CountIncW-1:0] count_inc, count_drive;
  logic irq;
  sample_index_t sample_index;
  logic [MaxBands-1:0][CarrFreqW-1:0] band_if;

  // Same-cycle injection, aligned on the DUT's global write for stimulus timing only
  logic inject_irq_same;
  int inject_irq_bit;
  logic inject_count_same;
  int inject_count_index;
  logic [CountIncW-1:0] inject_count_amount;
  logic global_write_seen;
  logic [11:0] global_offset_seen;

  assign global_write_seen  = dut.u_global.global_write;
  assign global_offset_seen = dut.u_global.offset;

  always_comb begin
    irq_event = irq_drive;
    count_inc = count_drive;
    if (inject_irq_same && global_write_seen && global_offset_seen == 12'h010) begin
      irq_event[inject_irq_bit] = 1'b1;
    end
    if (inject_count_same && global_write_seen &&
        global_offset_seen == 12'(12'h040 + 4 * inject_count_index)) begin
      count_inc[inject_count_index] = inject_count_amount;
    end
  end

  always #1.3 clk = !clk;

  lgn_regs_axil #(
      .NumChannels(NumChannels),
      .NumBands(NumBands),
      .HasDma(HasDma),
      .HasAiding(HasAiding),
      .HasNotch(HasNotch),
      .HasAcq(HasAcq)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .s_axil_awaddr_i(awaddr),
      .s_axil_awprot_i(3'b000),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i(wdata),
      .s_axil_wstrb_i(wstrb),
      .s_axil_wvalid_i(wvalid),
      .s_axil_wready_o(wready),
      .s_axil_bresp_o(bresp),
      .s_axil_bvalid_o(bvalid),
      .s_axil_bready_i(bready),
      .s_axil_araddr_i(araddr),
      .s_axil_arprot_i(3'b000),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o(rdata),
      .s_axil_rresp_o(rresp),
      .s_axil_rvalid_o(rvalid),
      .s_axil_rready_i(rready),
      .unit_req_o(unit_req),
      .unit_rsp_i(unit_rsp),
      .irq_event_i(irq_event),
      .count_inc_i(count_inc),
      .irq_o(irq),
      .sample_index_i(sample_index),
      .band_if_o(band_if)
  );

  // Check bookkeeping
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

  // Sample index, one step per eight cycles
  logic [ 2:0] slot = '0;
  logic [63:0] index_base = 64'h0000_00AB_0000_0000;
  always @(posedge clk) begin
    slot <= slot + 1'b1;
    if (slot == 3'd7) sample_index <= sample_index + 1;
  end
  initial sample_index = index_base;

  // Register model from the specification
  logic [NumIrq-1:0] model_enable;
  logic [NumIrq-1:0] model_status;
  logic [47:0] model_if[2];
  logic [31:0] model_snap_hi;
  int unsigned model_count[NumCounters];

  task automatic model_reset();
    model_enable  = '0;
    model_status  = '0;
    model_if[0]   = '0;
    model_if[1]   = '0;
    model_snap_hi = '0;
    for (int k = 0; k < NumCounters; k++) model_count[k] = 0;
  endtask

  function automatic logic [31:0] unit_data(int port, logic [19:0] addr);
    return 32'h5A00_0000 ^ {8'(port), 4'h0, addr} ^ {addr[11:0], 20'h0};
  endfunction

  function automatic logic unit_error(logic [19:0] addr);
    return addr[7:2] == 6'h3F;
  endfunction

  function automatic void decode(input logic write, input logic [19:0] addr, input logic [3:0] strb,
                                 output expect_kind_e kind, output int port);
    kind = ExpectError;
    port = -1;
    if (write && strb != 4'hF) return;
    if (addr < 20'h01000) begin
      kind = ExpectGlobal;
    end else if (addr < 20'h01800) begin
      kind = ExpectUnit;
      port = PortInputCondL1;
    end else if (addr < 20'h02000) begin
      if (NumBands > 1) begin
        kind = ExpectUnit;
        port = PortInputCondL5;
      end
    end else if (addr < 20'h03000) begin
      kind = ExpectUnit;
      port = PortMeasDma;
    end else if (addr < 20'h04000) begin
      if (HasAcq) begin
        kind = ExpectUnit;
        port = PortAcq;
      end
    end else if (addr < 20'h07000) begin
      // Tracking, gain unit and lock unit global blocks
      kind = ExpectUnit;
      port = PortTracking;
    end else if (addr < 20'h08000) begin
      if (HasAiding) begin
        kind = ExpectUnit;
        port = PortAid;
      end
    end else if (addr >= 20'h10000 && addr < 20'h10000 + 20'(NumChannels * 256)) begin
      kind = ExpectUnit;
      port = PortChannel;
    end else if ((addr[19:16] == 4'h2 || addr[19:16] == 4'h3 || addr[19:16] == 4'h5)
                 && addr[15:0] < 16'(NumChannels * 256)) begin
      // Tracking, lock unit and gain unit channel blocks
      kind = ExpectUnit;
      port = PortTracking;
    end else if (addr >= 20'h40000 && addr < 20'h50000) begin
      kind = ExpectUnit;
      port = PortCodeRam;
    end
  endfunction

  // Global block expectation at issue time; no write to the same register is in flight
  function automatic void global_expect(input logic write, input logic [19:0] addr,
                                        output logic error, output logic [31:0] data,
                                        output logic check_data);
    logic [11:0] offset = addr[11:0];
    error = 1'b0;
    data = '0;
    check_data = 1'b1;
    case (offset)
      12'h000: begin
        data  = 32'h4C47_4E53;
        error = write;
      end
      12'h004: begin
        data  = 32'h0001_0000;
        error = write;
      end
      12'h008: begin
        data  = ExpBuild;
        error = write;
      end
      12'h010: data = 32'(model_status);
      12'h014: data = 32'(model_enable);
      12'h018: begin
        data  = 32'(model_status & model_enable);
        error = write;
      end
      12'h020: begin
        error = write;
        check_data = 1'b0;
      end
      12'h024: begin
        error = write;
        check_data = 1'b0;
      end
      12'h030: data = model_if[0][31:0];
      12'h034: data = 32'(model_if[0][47:32]);
      12'h038: data = model_if[1][31:0];
      12'h03C: data = 32'(model_if[1][47:32]);
      12'h040, 12'h044, 12'h048, 12'h04C, 12'h050: data = model_count[(offset-12'h040)/4];
      default: error = 1'b1;
    endcase
    if (error) data = '0;
  endfunction

  task automatic global_apply(logic [19:0] addr, logic [31:0] value);
    case (addr[11:0])
      12'h010: model_status = model_status & ~value[NumIrq-1:0];
      12'h014: model_enable = value[NumIrq-1:0];
      12'h030: model_if[0][31:0] = value;
      12'h034: model_if[0][47:32] = value[15:0];
      12'h038: model_if[1][31:0] = value;
      12'h03C: model_if[1][47:32] = value[15:0];
      12'h040, 12'h044, 12'h048, 12'h04C, 12'h050: model_count[(addr[11:0]-12'h040)/4] = 0;
      default: ;
    endcase
  endtask

  // Transaction queues
  txn_t wq[$];
  txn_t rq[$];
  int aw_idx, w_idx, ar_idx;
  int writes_done, reads_done;
  int aw_first, w_first;
  unit_access_t unit_log[$];

  // Master knobs
  int max_delay = 4;
  int ready_percent = 60;
  int force_aw_lead = 0;
  int force_w_lead = 0;

  task automatic push(logic write, logic [19:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    txn_t t;
    t.write = write;
    t.addr  = addr;
    t.data  = data;
    t.strb  = strb;
    decode(write, addr, strb, t.kind, t.port);
    t.check_data = 1'b1;
    t.rdata = '0;
    t.error = 1'b1;
    t.index_low = sample_index;
    if (t.kind == ExpectUnit) begin
      t.error = unit_error(addr);
      t.rdata = t.error ? '0 : unit_data(t.port, addr);
    end else if (t.kind == ExpectGlobal) begin
      global_expect(write, addr, t.error, t.rdata, t.check_data);
    end
    if (write) wq.push_back(t);
    else rq.push_back(t);
  endtask

  function automatic int outstanding();
    return (wq.size() - writes_done) + (rq.size() - reads_done);
  endfunction

  task automatic wait_idle();
    while (outstanding() != 0) @(posedge clk);
  endtask

  function automatic int random_delay();
    int r = $urandom_range(0, 99);
    if (r < 40) return 0;
    if (r < 90) return $urandom_range(1, max_delay);
    return $urandom_range(max_delay, 3 * max_delay + 1);
  endfunction

  // AW driver
  int aw_wait = 0;
  longint aw_cycle[int];
  longint w_cycle[int];
  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      aw_wait <= 0;
      if (releasing && aw_idx < wq.size()) begin
        awvalid <= 1'b1;
        awaddr  <= wq[aw_idx].addr;
      end
    end else if (awvalid && awready) begin
      aw_cycle[aw_idx] = cycle;
      aw_idx++;
      awvalid <= 1'b0;
      aw_wait <= random_delay() + force_w_lead;
    end else if (!awvalid && aw_idx < wq.size()) begin
      if (aw_wait == 0) begin
        awvalid <= 1'b1;
        awaddr  <= wq[aw_idx].addr;
      end else aw_wait <= aw_wait - 1;
    end
  end

  // W driver
  int w_wait = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
      w_wait <= 0;
      if (releasing && w_idx < wq.size()) begin
        wvalid <= 1'b1;
        wdata  <= wq[w_idx].data;
        wstrb  <= wq[w_idx].strb;
      end
    end else if (wvalid && wready) begin
      w_cycle[w_idx] = cycle;
      w_idx++;
      wvalid <= 1'b0;
      w_wait <= random_delay() + force_aw_lead;
    end else if (!wvalid && w_idx < wq.size()) begin
      if (w_wait == 0) begin
        wvalid <= 1'b1;
        wdata  <= wq[w_idx].data;
        wstrb  <= wq[w_idx].strb;
      end else w_wait <= w_wait - 1;
    end
  end

  // AR driver
  int ar_wait = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      ar_wait <= 0;
      if (releasing && ar_idx < rq.size()) begin
        arvalid <= 1'b1;
        araddr  <= rq[ar_idx].addr;
      end
    end else if (arvalid && arready) begin
      ar_idx++;
      arvalid <= 1'b0;
      ar_wait <= random_delay();
    end else if (!arvalid && ar_idx < rq.size()) begin
      if (ar_wait == 0) begin
        arvalid <= 1'b1;
        araddr  <= rq[ar_idx].addr;
      end else ar_wait <= ar_wait - 1;
    end
  end

  // Response backpressure
  always @(posedge clk) begin
    bready <= ($urandom_range(0, 99) < ready_percent);
    rready <= ($urandom_range(0, 99) < ready_percent);
  end

  // Payload held while valid and not ready
  logic [19:0] awaddr_hold, araddr_hold;
  logic [35:0] w_hold;
  logic aw_stall, w_stall, ar_stall;
  always @(posedge clk) begin
    if (rst_n) begin
      if (aw_stall) check(awvalid && awaddr == awaddr_hold, "awaddr held");
      if (w_stall) check(wvalid && {wdata, wstrb} == w_hold, "wdata held");
      if (ar_stall) check(arvalid && araddr == araddr_hold, "araddr held");
    end
    aw_stall <= rst_n && awvalid && !awready;
    w_stall <= rst_n && wvalid && !wready;
    ar_stall <= rst_n && arvalid && !arready;
    awaddr_hold <= awaddr;
    araddr_hold <= araddr;
    w_hold <= {wdata, wstrb};
  end

  // Unit access log: the access must be found when its response arrives
  function automatic bit take_unit_access(int port, logic write, logic [19:0] addr,
                                          logic [31:0] wdata);
    foreach (unit_log[i]) begin
      if (unit_log[i].port == port && unit_log[i].write == write && unit_log[i].addr == addr &&
          (!write || unit_log[i].wdata == wdata)) begin
        unit_log.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // B checker
  logic [1:0] bresp_hold;
  logic b_stall;
  always @(posedge clk) begin
    if (rst_n) begin
      if (b_stall) check(bvalid && bresp == bresp_hold, "B held while not ready");
      if (bvalid && bready) begin
        if (writes_done >= aw_idx || writes_done >= w_idx) begin
          check(1'b0, "B response without a write");
        end else begin
          automatic txn_t t = wq[writes_done];
          check(bresp == (t.error ? RespSlvErr : RespOkay), $sformatf(
                "bresp %0d for write %05h data %08h strb %h", bresp, t.addr, t.data, t.strb));
          if (t.kind == ExpectUnit) begin
            check(take_unit_access(t.port, 1'b1, t.addr, t.data), $sformatf(
                  "write %05h reached unit %0d", t.addr, t.port));
          end
          if (t.kind == ExpectGlobal && !t.error) global_apply(t.addr, t.data);
          if (aw_cycle.exists(writes_done) && w_cycle.exists(writes_done)) begin
            if (aw_cycle[writes_done] < w_cycle[writes_done]) aw_first++;
            if (w_cycle[writes_done] < aw_cycle[writes_done]) w_first++;
          end
          writes_done++;
        end
      end
    end
    b_stall <= rst_n && bvalid && !bready;
    bresp_hold <= bresp;
  end

  // R checker
  logic [33:0] r_hold;
  logic r_stall;
  always @(posedge clk) begin
    if (rst_n) begin
      if (r_stall) check(rvalid && {rdata, rresp} == r_hold, "R held while not ready");
      if (rvalid && rready) begin
        if (reads_done >= ar_idx) begin
          check(1'b0, "R response without a read");
        end else begin
          automatic txn_t t = rq[reads_done];
          check(rresp == (t.error ? RespSlvErr : RespOkay), $sformatf(
                "rresp %0d for read %05h", rresp, t.addr));
          if (t.kind == ExpectUnit) begin
            check(rdata == t.rdata, $sformatf(
                  "read %05h data %08h, expected %08h", t.addr, rdata, t.rdata));
            check(take_unit_access(t.port, 1'b0, t.addr, '0), $sformatf(
                  "read %05h reached unit %0d", t.addr, t.port));
          end else if (t.kind == ExpectGlobal && !t.error && t.addr[11:0] == 12'h020) begin
            automatic longint unsigned low = t.index_low;
            automatic longint unsigned seen = {sample_index[63:32], rdata};
            check(seen >= low && seen <= sample_index, $sformatf(
                  "SAMPLE_INDEX low %08h outside [%0h, %0h]", rdata, low, sample_index));
            model_snap_hi = sample_index[63:32];
          end else if (t.kind == ExpectGlobal && !t.error && t.addr[11:0] == 12'h024) begin
            check(rdata == model_snap_hi, $sformatf(
                  "SAMPLE_INDEX high %08h, expected %08h", rdata, model_snap_hi));
          end else if (t.check_data) begin
            check(rdata == t.rdata, $sformatf(
                  "read %05h data %08h, expected %08h", t.addr, rdata, t.rdata));
          end
          reads_done++;
        end
      end
    end
    r_stall <= rst_n && rvalid && !rready;
    r_hold  <= {rdata, rresp};
  end

  // Unit responders with random latency
  int unit_wait[NumRegPorts];
  logic [NumRegPorts-1:0] unit_busy;
  always @(posedge clk) begin
    for (int p = 0; p < NumRegPorts; p++) begin
      if (!rst_n) begin
        unit_rsp[p]  <= '0;
        unit_busy[p] <= 1'b0;
      end else if (unit_rsp[p].ready) begin
        unit_rsp[p]  <= '0;
        unit_busy[p] <= 1'b0;
      end else if (unit_req[p].valid) begin
        if (!unit_busy[p]) begin
          unit_access_t a;
          a.port  = p;
          a.write = unit_req[p].write;
          a.addr  = unit_req[p].addr;
          a.wdata = unit_req[p].write ? unit_req[p].wdata : '0;
          unit_log.push_back(a);
          unit_busy[p] <= 1'b1;
          // A few answers come at the answer bound, RegAnswerCycles after the request
          unit_wait[p] = ($urandom_range(0, 49) == 0) ? RegAnswerCycles - 1 : $urandom_range(0, 5);
        end
        if (unit_wait[p] == 0) begin
          unit_rsp[p].ready <= 1'b1;
          unit_rsp[p].error <= unit_error(unit_req[p].addr);
          unit_rsp[p].rdata <= unit_error(
              unit_req[p].addr
          ) ? $urandom() : unit_data(
              p, unit_req[p].addr
          );
        end else begin
          unit_wait[p] = unit_wait[p] - 1;
        end
      end
    end
  end

  // No ready or response while in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      check({awready, wready, arready, bvalid, rvalid, irq} == '0,
            "ready, valid or irq high in reset");
    end
  end

  // Random addresses over every region
  function automatic logic [19:0] random_addr();
    int r = $urandom_range(0, 99);
    logic [19:0] a;
    if (r < 30) begin
      logic [11:0] offs[] = '{
          12'h000,
          12'h004,
          12'h008,
          12'h010,
          12'h014,
          12'h018,
          12'h020,
          12'h024,
          12'h030,
          12'h034,
          12'h038,
          12'h03C,
          12'h040,
          12'h044,
          12'h048,
          12'h04C,
          12'h050,
          12'h00C,
          12'h01C,
          12'h028,
          12'h054,
          12'hFFC,
          12'h100,
          12'h002
      };
      return {8'h00, offs[$urandom_range(0, offs.size()-1)]};
    end else if (r < 70) begin
      case ($urandom_range(
          0, 7
      ))
        0: a = 20'h01000 + 20'($urandom_range(0, 'h7FF));
        1: a = 20'h01800 + 20'($urandom_range(0, 'h7FF));
        2: a = 20'h02000 + 20'($urandom_range(0, 'hFFF));
        3: a = 20'h04000 + 20'($urandom_range(0, 'hFFF));
        4: a = 20'h10000 + 20'($urandom_range(0, NumChannels * 256 - 1));
        5: a = 20'h20000 + 20'($urandom_range(0, NumChannels * 256 - 1));
        default: a = 20'h40000 + 20'($urandom_range(0, 'hFFFF));
      endcase
      return {a[19:2], 2'b00};
    end else begin
      case ($urandom_range(
          0, 5
      ))
        0: a = 20'h03000 + 20'($urandom_range(0, 'hFFF));
        1: a = 20'h05000 + 20'($urandom_range(0, 'hAFFF));
        2: a = 20'h10000 + 20'(NumChannels * 256) + 20'($urandom_range(0, 'hBFFF));
        3: a = 20'h20000 + 20'(NumChannels * 256) + 20'($urandom_range(0, 'h1BFFF));
        default: a = 20'h50000 + 20'($urandom_range(0, 'hAFFFF));
      endcase
      return {a[19:2], 2'b00};
    end
  endfunction

  // Only one direction at a time may be in flight on a global register
  function automatic bit global_conflict(logic write, logic [19:0] addr);
    if (addr >= 20'h01000) return 1'b0;
    if (write) begin
      for (int i = reads_done; i < rq.size(); i++) if (rq[i].addr == addr) return 1'b1;
    end else begin
      for (int i = writes_done; i < wq.size(); i++) if (wq[i].addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic random_traffic(int count);
    for (int n = 0; n < count; n++) begin
      logic write = $urandom_range(0, 1);
      logic [19:0] addr = random_addr();
      logic [3:0] strb = ($urandom_range(0, 9) == 0) ? 4'($urandom_range(0, 14)) : 4'hF;
      logic [31:0] data = $urandom();
      if (addr == 20'h00010) data = '0;
      while (outstanding() > 6 || global_conflict(write, addr)) @(posedge clk);
      push(write, addr, data, strb);
      if ($urandom_range(0, 3) == 0) @(posedge clk);
    end
  endtask

  task automatic write_wait(logic [19:0] addr, logic [31:0] data);
    push(1'b1, addr, data);
    wait_idle();
  endtask

  task automatic read_expect(logic [19:0] addr);
    push(1'b0, addr, '0);
    wait_idle();
  endtask

  // Read a global register and return the value, checking only the response code
  task automatic read_value(logic [19:0] addr, output logic [31:0] value);
    txn_t t;
    t.write = 1'b0;
    t.addr = addr;
    t.data = '0;
    t.strb = 4'hF;
    t.kind = ExpectGlobal;
    t.port = -1;
    t.error = 1'b0;
    t.rdata = '0;
    t.check_data = 1'b0;
    t.index_low = sample_index;
    rq.push_back(t);
    while (reads_done < rq.size()) begin
      @(posedge clk);
      if (rvalid && rready) value = rdata;
    end
  endtask

  task automatic apply_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    wq.delete();
    rq.delete();
    aw_idx = 0;
    w_idx = 0;
    ar_idx = 0;
    writes_done = 0;
    reads_done = 0;
    aw_cycle.delete();
    w_cycle.delete();
    unit_log.delete();
    model_reset();
  endtask

  task automatic release_reset();
    releasing <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    releasing <= 1'b0;
  endtask

  // Tests
  task automatic test_random();
    max_delay = 4;
    random_traffic(3000);
    wait_idle();
    check(aw_first > 0 && w_first > 0, $sformatf("AW first %0d, W first %0d", aw_first, w_first));
    ready_percent = 95;
    max_delay = 1;
    random_traffic(1000);
    wait_idle();
  endtask

  task automatic test_errors();
    logic [31:0] value;
    // Identification and build
    read_expect(20'h00000);
    read_expect(20'h00004);
    read_expect(20'h00008);
    // Read-only registers refuse writes
    write_wait(20'h00000, 32'h1234_5678);
    write_wait(20'h00004, 32'h1);
    write_wait(20'h00008, 32'h1);
    write_wait(20'h00018, 32'h1);
    write_wait(20'h00020, 32'h1);
    write_wait(20'h00024, 32'h1);
    read_expect(20'h00000);
    // Acquisition and unmapped addresses
    for (int i = 0; i < 16; i++) begin
      write_wait(20'h03000 + 20'(i * 4), $urandom());
      read_expect(20'h03000 + 20'(i * 256));
    end
    write_wait(20'h14000, 32'h1);
    read_expect(20'h14000);
    read_expect(20'h24000);
    read_expect(20'hFFFFC);
    read_expect(20'h00054);
    // Partial strobes, on unit and global addresses
    for (int s = 0; s < 15; s++) begin
      push(1'b1, 20'h10000 + 20'(s * 4), $urandom(), 4'(s));
      push(1'b1, 20'h00014, $urandom(), 4'(s));
      wait_idle();
    end
    read_expect(20'h00014);
    // AW well ahead of W, then W well ahead of AW
    force_aw_lead = 0;
    force_w_lead = 0;
    max_delay = 0;
    for (int i = 0; i < 8; i++) begin
      force_aw_lead = 12;
      push(1'b1, 20'h00030, $urandom());
      push(1'b1, 20'h40000 + 20'(i * 4), $urandom());
      wait_idle();
      read_expect(20'h00030);
      force_aw_lead = 0;
      force_w_lead  = 12;
      push(1'b1, 20'h00038, $urandom());
      push(1'b1, 20'h02000 + 20'(i * 4), $urandom());
      wait_idle();
      force_w_lead = 0;
      read_expect(20'h00038);
      read_expect(20'h0003C);
    end
    check(aw_first > 0 && w_first > 0, $sformatf("AW first %0d, W first %0d", aw_first, w_first));
    // Band IF outputs follow the registers
    write_wait(20'h00030, 32'hDEAD_BEEF);
    write_wait(20'h00034, 32'hFFFF_8001);
    write_wait(20'h00038, 32'h0123_4567);
    write_wait(20'h0003C, 32'h0000_0089);
    read_expect(20'h00034);
    read_expect(20'h0003C);
    check(band_if[0] == 48'h8001_DEAD_BEEF, $sformatf("IF_L1 out %012h", band_if[0]));
    check(band_if[1] == 48'h0089_0123_4567, $sformatf("IF_L5 out %012h", band_if[1]));
    read_value(20'h00000, value);
    check(value == 32'h4C47_4E53, $sformatf("ID %08h", value));
  endtask

  task automatic pulse_irq(int bit_index);
    irq_drive[bit_index] <= 1'b1;
    @(posedge clk);
    irq_drive[bit_index] <= 1'b0;
  endtask

  task automatic test_irq();
    logic [31:0] value;
    // Status, raw and irq_o timing
    write_wait(20'h00014, 32'h0003_FFFF);
    for (int b = 0; b < NumIrq; b++) begin
      check(irq == 1'b0, "irq low before the event");
      @(posedge clk);
      irq_drive[b] <= 1'b1;
      @(posedge clk);
      irq_drive[b] <= 1'b0;
      @(posedge clk);
      check(irq == 1'b0, $sformatf("irq one cycle early for bit %0d", b));
      @(posedge clk);
      check(irq == 1'b1, $sformatf("irq not high one cycle after bit %0d was set", b));
      read_value(20'h00010, value);
      check(value == (32'h1 << b), $sformatf("IRQ_STATUS %08h for bit %0d", value, b));
      read_value(20'h00018, value);
      check(value == (32'h1 << b), $sformatf("IRQ_RAW %08h for bit %0d", value, b));
      write_wait(20'h00010, 32'h1 << b);
      read_value(20'h00010, value);
      check(value == 0, $sformatf("IRQ_STATUS %08h after clearing bit %0d", value, b));
      repeat (2) @(posedge clk);
      check(irq == 1'b0, "irq low after clear");
    end

    // Enable gates irq_o and IRQ_RAW, not IRQ_STATUS
    pulse_irq(5);
    pulse_irq(9);
    write_wait(20'h00014, 32'h0000_0020);
    repeat (2) @(posedge clk);
    check(irq == 1'b1, "irq with bit 5 enabled");
    read_value(20'h00018, value);
    check(value == 32'h20, $sformatf("IRQ_RAW %08h", value));
    write_wait(20'h00014, 32'h0000_0000);
    repeat (2) @(posedge clk);
    check(irq == 1'b0, "irq with nothing enabled");
    read_value(20'h00010, value);
    check(value == 32'h220, $sformatf("IRQ_STATUS %08h with bits 5 and 9", value));
    // Clearing one bit leaves the other
    write_wait(20'h00010, 32'h0000_0200);
    read_value(20'h00010, value);
    check(value == 32'h20, $sformatf("IRQ_STATUS %08h after clearing bit 9", value));
    write_wait(20'h00010, 32'hFFFF_FFFF);
    read_value(20'h00010, value);
    check(value == 32'h0, $sformatf("IRQ_STATUS %08h after clearing all", value));

    // Event in the same cycle as the clearing write
    pulse_irq(7);
    inject_irq_same = 1'b1;
    inject_irq_bit  = 7;
    write_wait(20'h00010, 32'h0000_0080);
    inject_irq_same = 1'b0;
    read_value(20'h00010, value);
    check(value == 32'h80, $sformatf("IRQ_STATUS %08h after clear with same-cycle event", value));
    write_wait(20'h00010, 32'h0000_0080);
    read_value(20'h00010, value);
    check(value == 32'h0, $sformatf("IRQ_STATUS %08h after clear", value));

    // Counters: sums, saturation, clear, clear with a same-cycle event
    begin
      int unsigned sum[NumCounters];
      for (int k = 0; k < NumCounters; k++) sum[k] = 0;
      for (int n = 0; n < 200; n++) begin
        @(posedge clk);
        for (int k = 0; k < NumCounters; k++) begin
          int unsigned amount = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 8) : 0;
          count_drive[k] <= CountIncW'(amount);
          sum[k] += amount;
        end
      end
      @(posedge clk);
      count_drive <= '0;
      for (int k = 0; k < NumCounters; k++) begin
        read_value(20'h00040 + 20'(4 * k), value);
        check(value == sum[k], $sformatf("counter %0d is %0d, expected %0d", k, value, sum[k]));
      end
    end
    for (int k = 0; k < NumCounters; k++) begin
      @(posedge clk);
      count_drive[k] <= 4'd8;
      repeat (8200) @(posedge clk);
      count_drive[k] <= 4'd0;
      read_value(20'h00040 + 20'(4 * k), value);
      check(value == 32'hFFFF, $sformatf("counter %0d saturates at %08h", k, value));
      inject_count_same   = 1'b1;
      inject_count_index  = k;
      inject_count_amount = 4'(k + 1);
      write_wait(20'h00040 + 20'(4 * k), $urandom());
      inject_count_same = 1'b0;
      read_value(20'h00040 + 20'(4 * k), value);
      check(value == k + 1, $sformatf("counter %0d is %0d after clear with event", k, value));
      write_wait(20'h00040 + 20'(4 * k), 32'h0);
      read_value(20'h00040 + 20'(4 * k), value);
      check(value == 0, $sformatf("counter %0d is %0d after clear", k, value));
    end
  endtask

  task automatic test_sample_index();
    logic [31:0] low, high;
    for (int n = 0; n < 40; n++) begin
      longint unsigned first, last, seen;
      sample_index = 64'h0000_0010_FFFF_FFF0 + 64'($urandom_range(0, 24)) + (64'(n) << 32);
      first = sample_index;
      read_value(20'h00020, low);
      last = sample_index;
      repeat ($urandom_range(0, 30)) @(posedge clk);
      read_value(20'h00024, high);
      seen = {high, low};
      check(seen >= first && seen <= last, $sformatf(
            "SAMPLE_INDEX %016h outside [%016h, %016h]", seen, first, last));
    end
  endtask

  task automatic test_reset();
    logic [31:0] value;
    for (int n = 0; n < 12; n++) begin
      write_wait(20'h00014, 32'h0000_0010);
      pulse_irq(4);
      count_drive[1] <= 4'd3;
      @(posedge clk);
      count_drive[1] <= 4'd0;
      repeat (2) @(posedge clk);
      model_status[4] = 1'b1;
      model_count[1] += 3;
      fork
        random_traffic(200);
      join_none
      repeat ($urandom_range(20, 300)) @(posedge clk);
      disable fork;
      apply_reset($urandom_range(1, 4));
      // Access in the first cycle after reset
      if (n % 2 == 0) push(1'b0, 20'h00000, '0);
      else push(1'b1, 20'h00030, 32'h0000_1234);
      push(1'b0, 20'h00014, '0);
      release_reset();
      @(posedge clk);
      check(awvalid === 1'b1 || arvalid === 1'b1, "access driven in the first cycle after reset");
      wait_idle();
      read_expect(20'h00030);
      read_value(20'h00010, value);
      check(value == 0, $sformatf("IRQ_STATUS %08h after reset", value));
      read_value(20'h00044, value);
      check(value == 0, $sformatf("counter %08h after reset", value));
      check(irq == 1'b0, "irq low after reset");
      check(band_if[1] == '0 && band_if[0] == ((n % 2 == 1) ? 48'h1234 : 48'h0), $sformatf(
            "band IF %024h after reset", band_if));
      random_traffic(50);
      wait_idle();
    end
  endtask

  initial begin
    string name;
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    irq_drive = '0;
    count_drive = '0;
    inject_irq_same = 1'b0;
    inject_count_same = 1'b0;
    inject_irq_bit = 0;
    inject_count_index = 0;
    inject_count_amount = '0;
    aw_idx = 0;
    w_idx = 0;
    ar_idx = 0;
    writes_done = 0;
    reads_done = 0;
    aw_first = 0;
    w_first = 0;
    model_reset();
    if (!$value$plusargs("TEST=%s", name)) name = "random";
    repeat (4) @(posedge clk);
    release_reset();
    repeat (2) @(posedge clk);

    case (name)
      "random": test_random();
      "errors": test_errors();
      "irq": test_irq();
      "sample_index": test_sample_index();
      "reset": test_reset();
      default: $fatal(1, "unknown test %s", name);
    endcase

    wait_idle();
    repeat (10) @(posedge clk);
    check(unit_log.size() == 0, $sformatf("%0d unit accesses without a response", unit_log.size()));
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
