// APB4 slave of the compact build. The first cycle with psel high and no open access
// hands the access to the register sequencer, whether or not penable is already high,
// so an access whose setup cycle fell in reset is still taken. The answer is
// registered and shown with pready until the access phase ends.
`include "lgn_assert.svh"

module lgn_regs_apb
  import lgn_pkg::*;
  import lgn_host_pkg::*;
#(
    parameter int unsigned NumChannels = 24,
    parameter int unsigned NumBands = 1,
    parameter bit HasDma = 1'b0,
    parameter bit HasAiding = 1'b0,
    parameter bit HasNotch = 1'b0,
    parameter bit HasAcq = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  RegAddrW-1:0] s_apb_paddr_i,
    input  logic                  s_apb_psel_i,
    input  logic                  s_apb_penable_i,
    input  logic                  s_apb_pwrite_i,
    input  logic [  RegDataW-1:0] s_apb_pwdata_i,
    input  logic [RegDataW/8-1:0] s_apb_pstrb_i,
    input  logic [           2:0] s_apb_pprot_i,
    output logic                  s_apb_pready_o,
    output logic [  RegDataW-1:0] s_apb_prdata_o,
    output logic                  s_apb_pslverr_o,

    output reg_req_t [NumRegPorts-1:0] unit_req_o,
    input  reg_rsp_t [NumRegPorts-1:0] unit_rsp_i,

    input  logic          [     NumIrq-1:0]                irq_event_i,
    input  logic          [NumCounters-1:0][CountIncW-1:0] count_inc_i,
    output logic                                           irq_o,
    input  sample_index_t                                  sample_index_i,
    output logic          [   MaxBands-1:0][CarrFreqW-1:0] band_if_o
);

  logic open_q, write_q, abandoned_q;
  logic pready_q, pslverr_q;
  logic [RegDataW-1:0] prdata_q;
  logic start, finish, drop_answer, close_abandoned;
  logic busy, done, done_error;
  logic [RegDataW-1:0] done_rdata;

  assign start = s_apb_psel_i && !open_q;
  assign finish = s_apb_psel_i && s_apb_penable_i && pready_q;

  // A master that drops psel before the end of the access phase has given the access
  // up, for example in its own reset. We let the sequencer finish it and throw the
  // answer away, so that a later access does not get it.
  assign drop_answer = abandoned_q || !s_apb_psel_i;
  assign close_abandoned = open_q && drop_answer && (done || pready_q);

  lgn_regs_global #(
      .NumChannels(NumChannels),
      .NumBands   (NumBands),
      .HasDma     (HasDma),
      .HasAiding  (HasAiding),
      .HasNotch   (HasNotch),
      .HasAcq     (HasAcq)
  ) u_global (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start),
      .start_write_i    (s_apb_pwrite_i),
      .start_addr_i     (s_apb_paddr_i),
      .start_wdata_i    (s_apb_pwdata_i),
      .start_strb_full_i(s_apb_pstrb_i == '1),
      .busy_o           (busy),
      .done_o           (done),
      .done_error_o     (done_error),
      .done_rdata_o     (done_rdata),
      .unit_req_o       (unit_req_o),
      .unit_rsp_i       (unit_rsp_i),
      .irq_event_i      (irq_event_i),
      .count_inc_i      (count_inc_i),
      .irq_o            (irq_o),
      .sample_index_i   (sample_index_i),
      .band_if_o        (band_if_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      write_q <= 1'b0;
      abandoned_q <= 1'b0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      if (start) begin
        open_q  <= 1'b1;
        write_q <= s_apb_pwrite_i;
      end
      if (done && !drop_answer) begin
        pready_q  <= 1'b1;
        pslverr_q <= done_error;
        prdata_q  <= write_q ? '0 : done_rdata;
      end
      if (finish || close_abandoned) begin
        open_q <= 1'b0;
        abandoned_q <= 1'b0;
        pready_q <= 1'b0;
        pslverr_q <= 1'b0;
        prdata_q <= '0;
      end else if (open_q && !s_apb_psel_i) begin
        abandoned_q <= 1'b1;
      end
    end
  end

  assign s_apb_pready_o  = pready_q;
  assign s_apb_prdata_o  = prdata_q;
  assign s_apb_pslverr_o = pslverr_q;

  // Protocol checks
  `LGN_ASSERT_KNOWN(a_psel_known, s_apb_psel_i)
  `LGN_ASSERT(
      a_access_held,
      s_apb_psel_i && s_apb_penable_i && !s_apb_pready_o |=> s_apb_psel_i && s_apb_penable_i && $stable
      ({s_apb_paddr_i, s_apb_pwrite_i, s_apb_pwdata_i, s_apb_pstrb_i}))
  `LGN_ASSERT(a_enable_after_setup, s_apb_penable_i |-> s_apb_psel_i)
  `LGN_ASSERT(a_ready_in_access, s_apb_pready_o |-> open_q && !busy && !abandoned_q)
  `LGN_ASSERT_NEVER(a_start_busy, start && busy)

`ifndef SYNTHESIS
  // An open access is answered within the answer bound of the units
  int unsigned answer_wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) answer_wait_q <= 0;
    else if (!open_q || pready_q || done) answer_wait_q <= 0;
    else answer_wait_q <= answer_wait_q + 1;
  end

  `LGN_ASSERT(a_answer_bound, answer_wait_q <= RegAnswerCycles)
`endif

endmodule
