// AXI4 write-only memory with ready backpressure, response latency and error injection
module meas_axi_mem (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [ 3:0] awid_i,
    input  logic [39:0] awaddr_i,
    input  logic [ 7:0] awlen_i,
    input  logic [ 2:0] awsize_i,
    input  logic [ 1:0] awburst_i,
    input  logic        awvalid_i,
    output logic        awready_o,
    input  logic [63:0] wdata_i,
    input  logic [ 7:0] wstrb_i,
    input  logic        wlast_i,
    input  logic        wvalid_i,
    output logic        wready_o,
    output logic [ 3:0] bid_o,
    output logic [ 1:0] bresp_o,
    output logic        bvalid_o,
    input  logic        bready_i
);

  // Settings the test changes at run time
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  bit stall = 1'b0;
  int latency_min = 1;
  int latency_max = 8;
  bit error_armed = 1'b0;
  logic [39:0] error_addr = '0;
  logic [1:0] error_resp = 2'b10;
  logic [39:0] region_base = '0;
  longint unsigned region_size = 64'h1000;

  // Results
  int checks = 0;
  int errors = 0;
  longint unsigned aw_count = 0;
  longint unsigned burst_count = 0;
  longint unsigned b_count = 0;
  longint unsigned b_ok_count = 0;
  int outstanding = 0;
  int max_outstanding = 0;
  longint unsigned last_error_cycle = 0;
  longint unsigned cycle = 0;
  logic [39:0] last_aw_addr = '0;

  logic [63:0] mem[logic [36:0]];
  logic [39:0] aw_queue[$];
  logic [64:0] w_queue[$];
  logic [1:0] b_resp_queue[$];
  longint unsigned b_time_queue[$];
  int beat_in_burst = 0;
  longint unsigned last_b_time = 0;

  logic aw_valid_prev, aw_ready_prev, w_valid_prev, w_ready_prev;
  logic [39:0] aw_addr_prev;
  logic [64:0] w_payload_prev;

  task automatic fail(string message);
    errors++;
    $error("axi memory: %s", message);
  endtask

  function automatic logic [63:0] read_word(logic [39:0] addr);
    if (!mem.exists(addr[39:3])) return 'x;
    return mem[addr[39:3]];
  endfunction

  function automatic bit has_word(logic [39:0] addr);
    return mem.exists(addr[39:3]);
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bresp_o <= '0;
      bid_o <= '0;
      aw_queue.delete();
      w_queue.delete();
      b_resp_queue.delete();
      b_time_queue.delete();
      beat_in_burst = 0;
      outstanding   = 0;
      aw_valid_prev <= 1'b0;
      w_valid_prev  <= 1'b0;
    end else begin
      cycle++;

      // Stability of the payload under backpressure
      if (aw_valid_prev && !aw_ready_prev) begin
        checks++;
        if (!awvalid_i || awaddr_i != aw_addr_prev) fail("AW dropped or changed while stalled");
      end
      if (w_valid_prev && !w_ready_prev) begin
        checks++;
        if (!wvalid_i || {wlast_i, wdata_i} != w_payload_prev)
          fail("W dropped or changed while stalled");
      end
      aw_valid_prev  <= awvalid_i;
      aw_ready_prev  <= awready_o;
      aw_addr_prev   <= awaddr_i;
      w_valid_prev   <= wvalid_i;
      w_ready_prev   <= wready_o;
      w_payload_prev <= {wlast_i, wdata_i};

      // Address handshake
      if (awvalid_i && awready_o) begin
        checks++;
        if (awlen_i != 8'd15) fail($sformatf("awlen %0d", awlen_i));
        if (awsize_i != 3'd3) fail($sformatf("awsize %0d", awsize_i));
        if (awburst_i != 2'b01) fail("awburst not INCR");
        if (awid_i != '0) fail("awid not zero");
        if (awaddr_i[6:0] != '0) fail($sformatf("awaddr %h not record aligned", awaddr_i));
        if (awaddr_i[11:0] > 12'hF80) fail($sformatf("burst at %h crosses 4 KB", awaddr_i));
        if (awaddr_i < region_base || awaddr_i >= region_base + region_size)
          fail($sformatf("burst at %h outside the ring", awaddr_i));
        aw_queue.push_back(awaddr_i);
        aw_count++;
        last_aw_addr = awaddr_i;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > 8) fail("more than 8 bursts outstanding");
      end

      // Data handshake
      if (wvalid_i && wready_o) begin
        checks++;
        if (wstrb_i != 8'hFF) fail("wstrb not all ones");
        if (wlast_i != (beat_in_burst == 15))
          fail($sformatf("wlast %0d on beat %0d", wlast_i, beat_in_burst));
        beat_in_burst = (beat_in_burst + 1) % 16;
        w_queue.push_back({wlast_i, wdata_i});
      end

      // Burst completion, in order
      if (aw_queue.size() > 0 && w_queue.size() >= 16) begin
        logic [39:0] addr;
        logic [1:0] resp;
        longint unsigned ready_time;
        addr = aw_queue.pop_front();
        resp = 2'b00;
        if (error_armed && addr == error_addr) begin
          resp = error_resp;
          error_armed = 1'b0;
        end
        for (int beat = 0; beat < 16; beat++) begin
          logic [64:0] payload;
          payload = w_queue.pop_front();
          if (resp == 2'b00) mem[addr[39:3]+37'(beat)] = payload[63:0];
        end
        burst_count++;
        ready_time = cycle + longint'($urandom_range(latency_max, latency_min));
        if (ready_time <= last_b_time) ready_time = last_b_time + 1;
        last_b_time = ready_time;
        b_resp_queue.push_back(resp);
        b_time_queue.push_back(ready_time);
      end

      // Response channel
      if (bvalid_o && bready_i) begin
        b_count++;
        outstanding--;
        if (bresp_o == 2'b00) b_ok_count++;
        else last_error_cycle = cycle;
        void'(b_resp_queue.pop_front());
        void'(b_time_queue.pop_front());
      end
      if (!(bvalid_o && !bready_i)) begin
        if (b_time_queue.size() > 0 && b_time_queue[0] <= cycle) begin
          bvalid_o <= 1'b1;
          bresp_o  <= b_resp_queue[0];
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      // Ready backpressure
      awready_o <= !stall && ($urandom_range(99) < aw_ready_pct);
      wready_o  <= !stall && ($urandom_range(99) < w_ready_pct);
    end
  end

endmodule
