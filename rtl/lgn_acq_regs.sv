// Register block and command state of the acquisition engine. It holds the
// capture and search configuration, turns CTRL writes into start and abort
// pulses, and keeps the status, the snapshot stamp and the results of the last
// finished search. Snapshot words and lane sums are read through short
// sequences that answer a few cycles after the request.
`include "lgn_assert.svh"

module lgn_acq_regs
  import lgn_pkg::*;
  import lgn_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output cap_cfg_t    cap_cfg_o,
    output search_cfg_t search_cfg_o,
    output acq_state_e  state_o,
    output logic        cap_start_o,
    output logic        search_start_o,
    output logic        abort_o,

    input logic          cap_first_i,
    input sample_index_t cap_index_i,
    input logic          cap_done_i,
    input logic          search_done_i,
    input acq_result_t   result_i,

    output logic                 snap_req_o,
    output logic                 snap_we_o,
    output logic [SnapAddrW-1:0] snap_addr_o,
    output logic [SnapDataW-1:0] snap_wdata_o,
    input  logic [SnapDataW-1:0] snap_rdata_i,

    input  logic [NcW-1:0] ring_head_i,
    output logic           rotate_o,

    output logic done_o
);

  // Register offsets
  localparam logic [11:0] OffCtrl = 12'h000;
  localparam logic [11:0] OffStatus = 12'h004;
  localparam logic [11:0] OffCapLen = 12'h008;
  localparam logic [11:0] OffRate = 12'h00C;
  localparam logic [11:0] OffCapShift = 12'h010;
  localparam logic [11:0] OffCapIndexLo = 12'h014;
  localparam logic [11:0] OffCapIndexHi = 12'h018;
  localparam logic [11:0] OffSnapAddr = 12'h01C;
  localparam logic [11:0] OffSnapData = 12'h020;
  localparam logic [11:0] OffCodeLen = 12'h030;
  localparam logic [11:0] OffCodeCfg = 12'h034;
  localparam logic [11:0] OffCodeTaps = 12'h038;
  localparam logic [11:0] OffCodeInit = 12'h03C;
  localparam logic [11:0] OffCodeShort = 12'h040;
  localparam logic [11:0] OffCodeMem = 12'h044;
  localparam logic [11:0] OffCohLen = 12'h050;
  localparam logic [11:0] OffNcCount = 12'h054;
  localparam logic [11:0] OffDoppStart = 12'h058;
  localparam logic [11:0] OffDoppStep = 12'h05C;
  localparam logic [11:0] OffDoppCount = 12'h060;
  localparam logic [11:0] OffSqShift = 12'h064;
  localparam logic [11:0] OffRatio = 12'h068;
  localparam logic [11:0] OffPeak = 12'h080;
  localparam logic [11:0] OffPeakCell = 12'h084;
  localparam logic [11:0] OffPeakBin = 12'h088;
  localparam logic [11:0] OffPeakFreq = 12'h08C;
  localparam logic [11:0] OffSecond = 12'h090;
  localparam logic [11:0] OffSecondCell = 12'h094;
  localparam logic [11:0] OffSearchCycles = 12'h098;
  localparam logic [11:0] OffLaneData = 12'h09C;

  // A lane read waits until its ring rotation has reached the lanes
  localparam int unsigned RotateWait = LaneDelay + 2;
  localparam int unsigned WaitW = $clog2(RotateWait + 1);

  // Configuration
  cap_cfg_t cap_q;
  search_cfg_t search_q;
  logic [SnapAddrW-1:0] snap_addr_q;

  // Command state and results
  acq_state_e state_q;
  logic search_pending_q, done_q, snap_valid_q, aborted_q;
  sample_index_t cap_index_q;
  acq_result_t result_q;
  logic [31:0] cycles_q, run_cycles_q;

  // Access decode
  logic access, write, read, busy;
  logic [11:0] offset;
  logic seq_busy_q;
  reg_rsp_t rsp_q;

  assign busy = state_q != AcqIdle;
  assign access = reg_req_i.valid && !rsp_q.ready && !seq_busy_q;
  assign write = access && reg_req_i.write;
  assign read = access && !reg_req_i.write;
  assign offset = {reg_req_i.addr[11:2], 2'b00};

  // Write checks
  logic [31:0] wdata;
  logic cfg_offset, value_ok, cfg_write;
  logic [CohLenW+NcCountW-1:0] total_q;
  logic code_ok, cmd_capture, cmd_search, cmd_abort, cmd_refused, cmd_start;
  logic [4:0] len_rem;

  assign wdata = reg_req_i.wdata;

  always_comb begin
    cfg_offset = 1'b1;
    value_ok = 1'b1;
    case (offset)
      OffCapLen: value_ok = wdata[13:0] != '0 && 32'(wdata[13:0]) <= SnapWords;
      OffRate: value_ok = wdata >= MinRate;
      OffSnapAddr: value_ok = 32'(wdata[13:0]) < SnapWords;
      OffCodeLen: value_ok = 32'(wdata[13:0]) >= MinCodeLen;
      OffCohLen: value_ok = 32'(wdata[15:0]) >= MinCohLen && 32'(wdata[15:0]) <= MaxCohLen;
      OffNcCount: value_ok = wdata[7:0] != '0;
      OffDoppCount: value_ok = wdata[7:0] != '0;
      OffCapShift, OffCodeCfg, OffCodeTaps, OffCodeInit, OffCodeShort, OffCodeMem,
      OffDoppStart, OffDoppStep, OffSqShift, OffRatio:
      ;
      default: cfg_offset = 1'b0;
    endcase
  end

  assign cfg_write = write && cfg_offset && value_ok && !busy;

  // Checks of a search command against the whole configuration
  assign len_rem = search_q.code_len[4:0];

  always_comb begin
    code_ok = 1'b0;
    case (search_q.code.src)
      SrcLfsr:
      code_ok = search_q.code.lfsr.stages_a inside {[1 : LfsrW]}
             && search_q.code.lfsr.stages_b inside {[1 : LfsrW]};
      SrcMemory: code_ok = len_rem == '0 || len_rem >= 5'd16;
      SrcOff: code_ok = 1'b0;
      default: code_ok = 1'b0;
    endcase
  end

  assign cmd_capture = wdata[0];
  assign cmd_search = wdata[1];
  assign cmd_abort = wdata[2];
  assign cmd_refused = !cmd_abort && (cmd_capture || cmd_search)
      && (busy || (cmd_search && !cmd_capture && !snap_valid_q)
          || (cmd_search && (!code_ok || 32'(total_q) > 4 * 32'(cap_q.cap_len))));
  assign cmd_start = write && offset == OffCtrl && !cmd_abort && !cmd_refused
      && (cmd_capture || cmd_search);

  assign abort_o = write && offset == OffCtrl && cmd_abort && busy;
  assign cap_start_o = cmd_start && cmd_capture;
  assign search_start_o = (cmd_start && cmd_search && !cmd_capture)
      || (state_q == AcqCapture && cap_done_i && search_pending_q && !abort_o);

  // Configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_q <= '{cap_len: SnapAddrW'(FullCapture), rate: DefaultRate, cap_shift: ShiftW'(5)};
      search_q <= '0;
      search_q.code_len <= ChipW'(1023);
      search_q.coh_len <= CohLenW'(2046);
      search_q.nc_count <= NcCountW'(1);
      search_q.dopp_count <= BinW'(1);
      search_q.ratio <= RatioW'(32);
      total_q <= '0;
    end else begin
      total_q <= (CohLenW + NcCountW)'(search_q.coh_len) * (CohLenW + NcCountW)'(search_q.nc_count);
      if (cfg_write) begin
        case (offset)
          OffCapLen: cap_q.cap_len <= wdata[SnapAddrW-1:0];
          OffRate: cap_q.rate <= wdata;
          OffCapShift: cap_q.cap_shift <= wdata[ShiftW-1:0];
          OffCodeLen: search_q.code_len <= wdata[ChipW-1:0];
          OffCodeCfg: begin
            search_q.code.src <= code_src_e'(wdata[1:0]);
            search_q.code.boc <= wdata[4];
            search_q.code.lfsr.stages_a <= wdata[20:16];
            search_q.code.lfsr.stages_b <= wdata[28:24];
          end
          OffCodeTaps: {search_q.code.lfsr.taps_b, search_q.code.lfsr.taps_a} <= wdata;
          OffCodeInit: {search_q.code.lfsr.init_b, search_q.code.lfsr.init_a} <= wdata;
          OffCodeShort: search_q.code.lfsr.short_len_a <= wdata[ChipW-1:0];
          OffCodeMem: search_q.code.mem_base <= wdata[CramAddrW-1:0];
          OffCohLen: search_q.coh_len <= wdata[CohLenW-1:0];
          OffNcCount: search_q.nc_count <= wdata[NcCountW-1:0];
          OffDoppStart: search_q.dopp_start <= $signed(wdata);
          OffDoppStep: search_q.dopp_step <= $signed(wdata);
          OffDoppCount: search_q.dopp_count <= wdata[BinW-1:0];
          OffSqShift: search_q.sq_shift <= wdata[ShiftW-1:0];
          OffRatio: search_q.ratio <= wdata[RatioW-1:0];
          default: ;
        endcase
      end
    end
  end

  assign cap_cfg_o = cap_q;
  assign search_cfg_o = search_q;

  // Command state
  logic search_done, cap_only_done;

  assign search_done = state_q == AcqSearch && search_done_i && !abort_o;
  assign cap_only_done = state_q == AcqCapture && cap_done_i && !search_pending_q && !abort_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AcqIdle;
      search_pending_q <= 1'b0;
      done_q <= 1'b0;
      snap_valid_q <= 1'b0;
      aborted_q <= 1'b0;
      cap_index_q <= '0;
      result_q <= '0;
      cycles_q <= '0;
      run_cycles_q <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= search_done || cap_only_done;
      if (cmd_start) begin
        done_q <= 1'b0;
        aborted_q <= 1'b0;
        search_pending_q <= cmd_capture && cmd_search;
        state_q <= cmd_capture ? AcqCapture : AcqSearch;
        if (cmd_capture) snap_valid_q <= 1'b0;
      end else if (abort_o) begin
        state_q <= AcqIdle;
        search_pending_q <= 1'b0;
        aborted_q <= 1'b1;
      end else if (state_q == AcqCapture && cap_done_i) begin
        snap_valid_q <= 1'b1;
        search_pending_q <= 1'b0;
        state_q <= search_pending_q ? AcqSearch : AcqIdle;
        if (!search_pending_q) done_q <= 1'b1;
      end else if (search_done) begin
        state_q <= AcqIdle;
        done_q <= 1'b1;
        result_q <= result_i;
        cycles_q <= run_cycles_q + 1'b1;
      end
      if (write && offset == OffSnapData && !busy) snap_valid_q <= 1'b1;
      if (state_q == AcqCapture && cap_first_i) cap_index_q <= cap_index_i;
      if (search_start_o) run_cycles_q <= '0;
      else if (state_q == AcqSearch) run_cycles_q <= run_cycles_q + 1'b1;
    end
  end

  assign state_o = state_q;

  // Snapshot and lane read sequences
  logic [WaitW-1:0] wait_q;
  logic snap_access, lane_read, seq_snap_q, snap_read_q;
  logic [31:0] seq_rdata_q;

  assign snap_access = access && offset == OffSnapData && !busy;
  assign lane_read = read && offset == OffLaneData && !busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_addr_q <= '0;
      seq_busy_q <= 1'b0;
      seq_snap_q <= 1'b0;
      snap_read_q <= 1'b0;
      wait_q <= '0;
      seq_rdata_q <= '0;
    end else begin
      snap_read_q <= 1'b0;
      if (cfg_write && offset == OffSnapAddr) snap_addr_q <= wdata[SnapAddrW-1:0];
      if (snap_access) begin
        snap_addr_q <= (32'(snap_addr_q) == SnapWords - 1) ? '0 : snap_addr_q + 1'b1;
        seq_busy_q <= 1'b1;
        seq_snap_q <= 1'b1;
        snap_read_q <= !reg_req_i.write;
        wait_q <= WaitW'(1);
        seq_rdata_q <= '0;
      end else if (lane_read) begin
        seq_busy_q <= 1'b1;
        seq_snap_q <= 1'b0;
        wait_q <= WaitW'(RotateWait);
        seq_rdata_q <= ring_head_i;
      end else if (seq_busy_q) begin
        if (snap_read_q) seq_rdata_q <= snap_rdata_i;
        if (wait_q != '0) wait_q <= wait_q - 1'b1;
        else seq_busy_q <= 1'b0;
      end
    end
  end

  assign snap_req_o = snap_access;
  assign snap_we_o = reg_req_i.write;
  assign snap_addr_o = snap_addr_q;
  assign snap_wdata_o = wdata;
  assign rotate_o = lane_read;

  // Read data and response
  logic [31:0] rdata;
  logic ok;

  always_comb begin
    rdata = '0;
    ok = 1'b1;
    case (offset)
      OffCtrl: ok = !(write && cmd_refused);
      OffStatus: begin
        rdata = {24'd0, aborted_q, snap_valid_q, result_q.pass, done_q, 2'd0, state_q};
        ok = !write;
      end
      OffCapLen: rdata = 32'(cap_q.cap_len);
      OffRate: rdata = cap_q.rate;
      OffCapShift: rdata = 32'(cap_q.cap_shift);
      OffCapIndexLo: begin
        rdata = cap_index_q[31:0];
        ok = !write;
      end
      OffCapIndexHi: begin
        rdata = cap_index_q[63:32];
        ok = !write;
      end
      OffSnapAddr: rdata = 32'(snap_addr_q);
      OffCodeLen: rdata = 32'(search_q.code_len);
      OffCodeCfg:
      rdata = {
        3'd0,
        search_q.code.lfsr.stages_b,
        3'd0,
        search_q.code.lfsr.stages_a,
        11'd0,
        search_q.code.boc,
        2'd0,
        search_q.code.src
      };
      OffCodeTaps: rdata = {search_q.code.lfsr.taps_b, search_q.code.lfsr.taps_a};
      OffCodeInit: rdata = {search_q.code.lfsr.init_b, search_q.code.lfsr.init_a};
      OffCodeShort: rdata = 32'(search_q.code.lfsr.short_len_a);
      OffCodeMem: rdata = 32'(search_q.code.mem_base);
      OffCohLen: rdata = 32'(search_q.coh_len);
      OffNcCount: rdata = 32'(search_q.nc_count);
      OffDoppStart: rdata = $unsigned(search_q.dopp_start);
      OffDoppStep: rdata = $unsigned(search_q.dopp_step);
      OffDoppCount: rdata = 32'(search_q.dopp_count);
      OffSqShift: rdata = 32'(search_q.sq_shift);
      OffRatio: rdata = 32'(search_q.ratio);
      OffPeak: begin
        rdata = result_q.peak;
        ok = !write;
      end
      OffPeakCell: begin
        rdata = 32'(result_q.peak_cell);
        ok = !write;
      end
      OffPeakBin: begin
        rdata = 32'(result_q.peak_bin);
        ok = !write;
      end
      OffPeakFreq: begin
        rdata = $unsigned(result_q.peak_freq);
        ok = !write;
      end
      OffSecond: begin
        rdata = result_q.second;
        ok = !write;
      end
      OffSecondCell: begin
        rdata = 32'(result_q.second_cell);
        ok = !write;
      end
      OffSearchCycles: begin
        rdata = cycles_q;
        ok = !write;
      end
      OffSnapData: ok = !busy;
      OffLaneData: ok = !write && !busy;
      default: ok = 1'b0;
    endcase
    if (write && cfg_offset && (busy || !value_ok)) ok = 1'b0;
    if (write) rdata = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (access && !snap_access && !lane_read) begin
        rsp_q.ready <= 1'b1;
        rsp_q.error <= !ok;
        rsp_q.rdata <= rdata;
      end else if (seq_busy_q && wait_q == '0) begin
        rsp_q.ready <= 1'b1;
        rsp_q.rdata <= (seq_snap_q && reg_req_i.write) ? '0 : seq_rdata_q;
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // Assertions
  `LGN_ASSERT(a_rsp_one_cycle, reg_rsp_o.ready |=> !reg_rsp_o.ready)
  `LGN_ASSERT(a_start_idle, cap_start_o |-> state_q == AcqIdle)
  `LGN_ASSERT(a_seq_request_held, seq_busy_q |-> reg_req_i.valid)
  `LGN_ASSERT_KNOWN(a_state_known, state_q)
  `LGN_COVER(c_abort_search, abort_o && state_q == AcqSearch)
  `LGN_COVER(c_abort_capture, abort_o && state_q == AcqCapture)

endmodule
