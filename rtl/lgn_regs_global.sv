// Register access sequencer and global register block, shared by the AXI4-Lite and
// APB slaves. The bus slave hands over one access at a time. We decode it to a
// region, answer the global block and refused accesses ourselves, and hold every other
// access on its unit's register port until the unit answers with rsp.ready, which it
// must do within RegAnswerCycles.
`include "lgn_assert.svh"

module lgn_regs_global
  import lgn_pkg::*;
  import lgn_host_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    parameter int unsigned NumBands = 2,
    parameter bit HasDma = 1'b1,
    parameter bit HasAiding = 1'b1,
    parameter bit HasNotch = 1'b1,
    parameter bit HasAcq = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // One access at a time from the bus slave
    input  logic                start_i,
    input  logic                start_write_i,
    input  logic [RegAddrW-1:0] start_addr_i,
    input  logic [RegDataW-1:0] start_wdata_i,
    input  logic                start_strb_full_i,
    output logic                busy_o,
    output logic                done_o,
    output logic                done_error_o,
    output logic [RegDataW-1:0] done_rdata_o,

    output reg_req_t [NumRegPorts-1:0] unit_req_o,
    input  reg_rsp_t [NumRegPorts-1:0] unit_rsp_i,

    input  logic          [     NumIrq-1:0]                irq_event_i,
    input  logic          [NumCounters-1:0][CountIncW-1:0] count_inc_i,
    output logic                                           irq_o,
    input  sample_index_t                                  sample_index_i,
    output logic          [   MaxBands-1:0][CarrFreqW-1:0] band_if_o
);

  localparam logic [RegDataW-1:0] BuildWord = {
    12'd0, HasAcq, HasNotch, HasAiding, HasDma, 4'd0, 4'(NumBands), 8'(NumChannels)
  };

  // Global register offsets
  localparam logic [11:0] OffId = 12'h000;
  localparam logic [11:0] OffVersion = 12'h004;
  localparam logic [11:0] OffBuild = 12'h008;
  localparam logic [11:0] OffIrqStatus = 12'h010;
  localparam logic [11:0] OffIrqEnable = 12'h014;
  localparam logic [11:0] OffIrqRaw = 12'h018;
  localparam logic [11:0] OffSampleLo = 12'h020;
  localparam logic [11:0] OffSampleHi = 12'h024;
  localparam logic [11:0] OffIfL1Lo = 12'h030;
  localparam logic [11:0] OffIfL1Hi = 12'h034;
  localparam logic [11:0] OffIfL5Lo = 12'h038;
  localparam logic [11:0] OffIfL5Hi = 12'h03C;
  localparam logic [11:0] OffCountBase = 12'h040;
  localparam int unsigned CountIndexW = $clog2(NumCounters);

  // Access in flight
  logic busy_q;
  target_e target_q;
  reg_req_t req_q;
  logic [NumRegPorts-1:0] port_q;
  logic start_global;
  logic [NumRegPorts-1:0] start_port;
  target_e start_target;

  // Completion
  logic done;
  logic done_error;
  logic [RegDataW-1:0] done_rdata;
  logic unit_ready;
  logic unit_error;
  logic [RegDataW-1:0] unit_rdata;

  // Global registers
  logic [NumIrq-1:0] irq_status_q, irq_status_d;
  logic [NumIrq-1:0] irq_enable_q;
  logic irq_q;
  logic [31:0] sample_hi_q;
  logic [MaxBands-1:0][CarrFreqW-1:0] band_if_q;
  logic [NumCounters-1:0][CounterW-1:0] count_q, count_d;

  logic global_access;
  logic global_write;
  logic global_error;
  logic [RegDataW-1:0] global_rdata;
  logic [11:0] offset;
  logic [NumIrq-1:0] irq_clear;
  logic [NumCounters-1:0] count_clear;
  logic count_hit;
  logic [CountIndexW-1:0] count_index;

  // Region decode
  always_comb begin
    start_global = 1'b0;
    start_port   = '0;
    case (start_addr_i[19:16])
      4'h0: begin
        case (start_addr_i[15:12])
          4'h0: start_global = 1'b1;
          4'h1: begin
            if (!start_addr_i[11]) start_port[PortInputCondL1] = 1'b1;
            else if (NumBands > 1) start_port[PortInputCondL5] = 1'b1;
          end
          4'h2: start_port[PortMeasDma] = 1'b1;
          4'h3: start_port[PortAcq] = HasAcq;
          4'h4, 4'h5, 4'h6: start_port[PortTracking] = 1'b1;
          4'h7: start_port[PortAid] = HasAiding;
          default: ;
        endcase
      end
      4'h1: start_port[PortChannel] = (32'(start_addr_i[15:8]) < NumChannels);
      4'h2, 4'h3, 4'h5: start_port[PortTracking] = (32'(start_addr_i[15:8]) < NumChannels);
      4'h4: start_port[PortCodeRam] = 1'b1;
      default: ;
    endcase

    if (start_write_i && !start_strb_full_i) begin
      start_global = 1'b0;
      start_port   = '0;
    end

    if (start_global) start_target = TargetGlobal;
    else if (|start_port) start_target = TargetUnit;
    else start_target = TargetError;
  end

  // Unit answer, one port at a time
  always_comb begin
    unit_ready = 1'b0;
    unit_error = 1'b0;
    unit_rdata = '0;
    for (int unsigned p = 0; p < NumRegPorts; p++) begin
      if (port_q[p]) begin
        unit_ready = unit_ready | unit_rsp_i[p].ready;
        unit_error = unit_error | unit_rsp_i[p].error;
        unit_rdata = unit_rdata | unit_rsp_i[p].rdata;
      end
    end
  end

  always_comb begin
    done = 1'b0;
    done_error = 1'b0;
    done_rdata = '0;
    if (busy_q) begin
      case (target_q)
        TargetGlobal: begin
          done = 1'b1;
          done_error = global_error;
          done_rdata = global_rdata;
        end
        TargetUnit: begin
          done = unit_ready;
          done_error = unit_error;
          done_rdata = unit_rdata;
        end
        TargetError: begin
          done = 1'b1;
          done_error = 1'b1;
        end
        default: ;
      endcase
    end
    if (done_error) done_rdata = '0;
  end

  // Access register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      target_q <= TargetError;
      req_q <= '0;
      port_q <= '0;
    end else begin
      if (start_i) begin
        busy_q <= 1'b1;
        target_q <= start_target;
        req_q.valid <= 1'b1;
        req_q.write <= start_write_i;
        req_q.addr <= start_addr_i;
        req_q.wdata <= start_write_i ? start_wdata_i : '0;
        port_q <= start_port;
      end else if (done) begin
        busy_q <= 1'b0;
        req_q.valid <= 1'b0;
        port_q <= '0;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumRegPorts; p++) begin
      unit_req_o[p] = req_q;
      unit_req_o[p].valid = port_q[p];
    end
  end

  assign busy_o = busy_q;
  assign done_o = done;
  assign done_error_o = done_error;
  assign done_rdata_o = done_rdata;

  // Global block decode
  assign global_access = busy_q && (target_q == TargetGlobal);
  assign global_write = global_access && req_q.write;
  assign offset = req_q.addr[11:0];
  assign count_index = offset[2+:CountIndexW];
  assign count_hit = (offset[11:2+CountIndexW] == OffCountBase[11:2+CountIndexW]) &&
      (offset[1:0] == 2'b00) && (32'(count_index) < NumCounters);

  always_comb begin
    global_rdata = '0;
    global_error = 1'b0;
    case (offset)
      OffId: begin
        global_rdata = BlockId;
        global_error = req_q.write;
      end
      OffVersion: begin
        global_rdata = BlockVersion;
        global_error = req_q.write;
      end
      OffBuild: begin
        global_rdata = BuildWord;
        global_error = req_q.write;
      end
      OffIrqStatus: global_rdata = 32'(irq_status_q);
      OffIrqEnable: global_rdata = 32'(irq_enable_q);
      OffIrqRaw: begin
        global_rdata = 32'(irq_status_q & irq_enable_q);
        global_error = req_q.write;
      end
      OffSampleLo: begin
        global_rdata = sample_index_i[31:0];
        global_error = req_q.write;
      end
      OffSampleHi: begin
        global_rdata = sample_hi_q;
        global_error = req_q.write;
      end
      OffIfL1Lo: global_rdata = band_if_q[BandL1][31:0];
      OffIfL1Hi: global_rdata = 32'(band_if_q[BandL1][CarrFreqW-1:32]);
      OffIfL5Lo: global_rdata = band_if_q[BandL5][31:0];
      OffIfL5Hi: global_rdata = 32'(band_if_q[BandL5][CarrFreqW-1:32]);
      default: begin
        global_error = 1'b1;
        for (int unsigned k = 0; k < NumCounters; k++) begin
          if (count_hit && (count_index == CountIndexW'(k))) begin
            global_rdata = 32'(count_q[k]);
            global_error = 1'b0;
          end
        end
      end
    endcase
  end

  // Interrupts
  assign irq_clear = (global_write && (offset == OffIrqStatus)) ? req_q.wdata[NumIrq-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event_i;

  // Counters saturate; an event in the clearing cycle is kept
  always_comb begin
    for (int unsigned k = 0; k < NumCounters; k++) begin
      logic [CounterW:0] sum;
      count_clear[k] = global_write && count_hit && (count_index == CountIndexW'(k));
      sum = {1'b0, count_clear[k] ? '0 : count_q[k]} + (CounterW + 1)'(count_inc_i[k]);
      count_d[k] = sum[CounterW] ? '1 : sum[CounterW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      sample_hi_q <= '0;
      band_if_q <= '0;
      count_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q <= |(irq_status_q & irq_enable_q);
      count_q <= count_d;
      if (global_access && !req_q.write && (offset == OffSampleLo)) begin
        sample_hi_q <= sample_index_i[63:32];
      end
      if (global_write) begin
        case (offset)
          OffIrqEnable: irq_enable_q <= req_q.wdata[NumIrq-1:0];
          OffIfL1Lo: band_if_q[BandL1][31:0] <= req_q.wdata;
          OffIfL1Hi: band_if_q[BandL1][CarrFreqW-1:32] <= req_q.wdata[CarrFreqW-33:0];
          OffIfL5Lo: band_if_q[BandL5][31:0] <= req_q.wdata;
          OffIfL5Hi: band_if_q[BandL5][CarrFreqW-1:32] <= req_q.wdata[CarrFreqW-33:0];
          default: ;
        endcase
      end
    end
  end

  assign irq_o = irq_q;
  assign band_if_o = band_if_q;

  // Checks
  `LGN_ASSERT(a_one_port, $onehot0(port_q))
  `LGN_ASSERT(a_port_busy, (|port_q) |-> busy_q && (target_q == TargetUnit))
  `LGN_ASSERT_STABLE(a_unit_req_stable, busy_q, done, req_q)
  `LGN_ASSERT_NEVER(a_unit_rsp_unrequested, |(unit_ready_vector() & ~port_q))
  `LGN_ASSERT_NEVER(a_start_busy, start_i && busy_q)
  `LGN_ASSERT_KNOWN(a_start_known, start_i)

`ifndef SYNTHESIS
  function automatic logic [NumRegPorts-1:0] unit_ready_vector();
    for (int unsigned p = 0; p < NumRegPorts; p++) unit_ready_vector[p] = unit_rsp_i[p].ready;
  endfunction

  // Every unit answers within RegAnswerCycles of its request
  int unsigned wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= 0;
    else if (!busy_q || done) wait_q <= 0;
    else wait_q <= wait_q + 1;
  end

  `LGN_ASSERT(a_unit_answer_bound, wait_q <= RegAnswerCycles)
`endif

endmodule
