// APB4 master and record FIFO reader of the compact-build testbench
package lgn_dv_compact_pkg;
  import lgn_pkg::*;
  import lgn_dv_pkg::*;

  localparam int unsigned ApbAnswerBound = RegAnswerCycles + 2;
  localparam int unsigned FifoRecords = 64;
  localparam logic [RegAddrW-1:0] FifoCtrl = RegionMeasDma + 20'h080;
  localparam logic [RegAddrW-1:0] FifoStatus = RegionMeasDma + 20'h084;
  localparam logic [RegAddrW-1:0] FifoData = RegionMeasDma + 20'h088;
  localparam logic [RegAddrW-1:0] FifoDropCount = RegionMeasDma + 20'h08C;

  // One access at a time, with a random idle gap between accesses
  class lgn_apb_master;
    virtual lgn_apb_if vif;
    lgn_rng rng;
    lgn_checker results;
    int unsigned max_gap;
    int unsigned writes;
    int unsigned reads;
    int unsigned longest;
    int unsigned last_wait;
    bit busy;

    function new(virtual lgn_apb_if vif, lgn_rng rng, lgn_checker results);
      this.vif = vif;
      this.rng = rng;
      this.results = results;
      max_gap = 2;
      writes = 0;
      reads = 0;
      longest = 0;
      last_wait = 0;
      busy = 0;
    endfunction

    function void idle();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
      busy = 0;
    endfunction

    // Setup phase, then the access phase until pready
    task automatic transfer(bit write, logic [19:0] addr, logic [31:0] wdata, logic [3:0] strb,
                            output logic [31:0] rdata, output bit error);
      int unsigned waited;
      int unsigned gap;
      while (busy) @(posedge vif.clk);
      busy = 1;
      gap = (max_gap == 0) ? 0 : rng.range(0, max_gap);
      repeat (gap) @(posedge vif.clk);
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : $urandom();
      vif.pstrb <= write ? strb : 4'h0;
      vif.pprot <= 3'(rng.range(0, 7));
      @(posedge vif.clk);
      vif.penable <= 1;
      waited = 1;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (vif.pready !== 1'b1 && waited < 1000);
      rdata = vif.prdata;
      error = vif.pslverr;
      vif.psel <= 0;
      vif.penable <= 0;
      // the cycle of pready counted from the setup cycle
      waited = waited - 1;
      last_wait = waited;
      if (waited > longest) longest = waited;
      results.check(waited <= ApbAnswerBound, $sformatf(
                    "APB access to 0x%05h answered %0d cycles after its setup", addr, waited));
      if (write || error)
        results.check(rdata == 0, $sformatf(
                      "prdata 0x%08h on a %s of 0x%05h", rdata, error ? "refused access" : "write",
                      addr));
      if (write) writes++;
      else reads++;
      busy = 0;
    endtask

    task automatic write(logic [19:0] addr, logic [31:0] data, output bit error,
                         input logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      transfer(1, addr, data, strb, rdata, error);
    endtask

    task automatic read(logic [19:0] addr, output logic [31:0] data, output bit error);
      transfer(0, addr, '0, 4'h0, data, error);
    endtask

    task automatic write_ok(logic [19:0] addr, logic [31:0] data);
      bit error;
      write(addr, data, error);
      results.check(!error, $sformatf("APB write 0x%05h answered pslverr", addr));
    endtask

    task automatic write_err(logic [19:0] addr, logic [31:0] data, input logic [3:0] strb = 4'hF);
      bit error;
      write(addr, data, error, strb);
      results.check(error, $sformatf("APB write 0x%05h (strobes %b) answered without pslverr", addr,
                                     strb));
    endtask

    task automatic read_ok(logic [19:0] addr, output logic [31:0] data);
      bit error;
      read(addr, data, error);
      results.check(!error, $sformatf("APB read 0x%05h answered pslverr", addr));
    endtask

    task automatic read_err(logic [19:0] addr);
      logic [31:0] data;
      bit error;
      read(addr, data, error);
      results.check(error, $sformatf("APB read 0x%05h answered without pslverr", addr));
    endtask

    task automatic read_expect(logic [19:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
      logic [31:0] data;
      read_ok(addr, data);
      results.check(
          (data & mask) == (expected & mask), $sformatf(
          "APB read 0x%05h gave 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data, expected, mask));
    endtask

    task automatic write_list(const ref lgn_reg_write_t writes[$]);
      foreach (writes[k]) write_ok(writes[k].addr, writes[k].data);
    endtask

    // One record from the FIFO, 32 words
    task automatic read_record(output logic [63:0] words[16]);
      logic [31:0] value;
      for (int w = 0; w < 32; w++) begin
        read_ok(FifoData, value);
        if (w % 2 == 0) words[w/2][31:0] = value;
        else words[w/2][63:32] = value;
      end
    endtask
  endclass
endpackage
