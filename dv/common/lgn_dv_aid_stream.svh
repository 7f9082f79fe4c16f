// AXI4-Stream master of the aiding records, included in a testbench module next to its interface

class lgn_aid_stream;
  virtual lgn_axis_if vif;
  lgn_rng rng;
  lgn_checker results;
  real gap_chance;  // chance that a ready beat waits one more cycle

  bit [127:0] pending_data[$];
  bit pending_last[$];

  // beats taken by the block, in order
  bit [127:0] taken_data[$];
  bit taken_last[$];
  longint taken_cycle[$];
  int unsigned records_taken;

  longint cycle;
  int unsigned ready_in_reset;  // cycles with tready not low during reset
  int unsigned stalled_cycles;  // cycles with tvalid high and tready low out of reset
  int unsigned longest_stall;
  int unsigned stall_run;

  function new(virtual lgn_axis_if vif, lgn_rng rng, lgn_checker results);
    this.vif = vif;
    this.rng = rng;
    this.results = results;
    gap_chance = 0.0;
    records_taken = 0;
    cycle = 0;
    ready_in_reset = 0;
    stalled_cycles = 0;
    longest_stall = 0;
    stall_run = 0;
  endfunction

  function void idle();
    vif.tvalid = 0;
    vif.tdata  = '0;
    vif.tlast  = 0;
  endfunction

  function void send(lgn_aid_record r);
    r.beats(pending_data, pending_last);
  endfunction

  function void send_beat(bit [127:0] data, bit last);
    pending_data.push_back(data);
    pending_last.push_back(last);
  endfunction

  // Beats not yet taken are forgotten; one on the bus is withdrawn in the next cycle
  function void flush();
    pending_data.delete();
    pending_last.delete();
  endfunction

  function bit busy();
    return pending_data.size() > 0;
  endfunction

  function void clear_log();
    taken_data.delete();
    taken_last.delete();
    taken_cycle.delete();
    records_taken = 0;
  endfunction

  task automatic wait_idle();
    while (busy()) @(posedge vif.clk);
  endtask

  task automatic run();
    bit holding;
    forever begin
      @(posedge vif.clk);
      cycle++;

      // tready and the beat taken at this edge
      if (!vif.rst_n) begin
        if (vif.tready !== 1'b0) ready_in_reset++;
        vif.tvalid <= 0;
        stall_run = 0;
        continue;
      end
      holding = 0;
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        if (pending_data.size() > 0) begin
          taken_data.push_back(pending_data.pop_front());
          taken_last.push_back(pending_last.pop_front());
          taken_cycle.push_back(cycle);
          if (taken_last[$]) records_taken++;
        end
        stall_run = 0;
      end else if (vif.tvalid === 1'b1) begin
        stalled_cycles++;
        stall_run++;
        if (stall_run > longest_stall) longest_stall = stall_run;
        holding = pending_data.size() > 0;
      end

      // next beat, held while it waits for tready
      if (holding) continue;
      if (pending_data.size() > 0 && !(gap_chance > 0.0 && rng.coin(gap_chance))) begin
        vif.tvalid <= 1;
        vif.tdata  <= pending_data[0];
        vif.tlast  <= pending_last[0];
      end else begin
        vif.tvalid <= 0;
        vif.tdata  <= '0;
        vif.tlast  <= 0;
      end
    end
  endtask
endclass
