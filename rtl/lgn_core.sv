// Lourdes-GNSS core, shared by the full and compact tops. The conditioned samples of
// every band go onto the sample bus, which feeds the correlator banks and the
// measurement timebase, and bank dumps pass through the dump arbiter into tracking,
// whose NCO updates go back to the banks. The host reaches every unit through the
// register slave (AXI4-Lite or APB), and channel control turns its writes into
// channel commands.
// Each bank gets its own registered copy of the sample bus and of the command and
// update broadcasts, to keep those wide nets short.
`include "lgn_assert.svh"

module lgn_core
  import lgn_pkg::*;
  import lgn_host_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    parameter int unsigned NumBands = 2,
    parameter bit HasDma = 1'b1,
    parameter bit HasAiding = 1'b1,
    parameter bit HasNotch = 1'b1,
    parameter bit HasAcq = 1'b0,
    // Registers on an APB slave in place of AXI4-Lite
    parameter bit HostApb = 1'b0,
    localparam int unsigned NumBanks = (NumChannels + SlotsPerBank - 1) / SlotsPerBank
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                sample_strobe_i,
    input iq4_t [NumBands-1:0] sample_i,

    input  logic [  RegAddrW-1:0] s_axil_awaddr_i,
    input  logic [           2:0] s_axil_awprot_i,
    input  logic                  s_axil_awvalid_i,
    output logic                  s_axil_awready_o,
    input  logic [  RegDataW-1:0] s_axil_wdata_i,
    input  logic [RegDataW/8-1:0] s_axil_wstrb_i,
    input  logic                  s_axil_wvalid_i,
    output logic                  s_axil_wready_o,
    output logic [           1:0] s_axil_bresp_o,
    output logic                  s_axil_bvalid_o,
    input  logic                  s_axil_bready_i,
    input  logic [  RegAddrW-1:0] s_axil_araddr_i,
    input  logic [           2:0] s_axil_arprot_i,
    input  logic                  s_axil_arvalid_i,
    output logic                  s_axil_arready_o,
    output logic [  RegDataW-1:0] s_axil_rdata_o,
    output logic [           1:0] s_axil_rresp_o,
    output logic                  s_axil_rvalid_o,
    input  logic                  s_axil_rready_i,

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

    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,

    output logic [  AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiDataW/8-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,

    input  logic [AxiIdW-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o,

    input  logic [127:0] s_axis_aid_tdata_i,
    input  logic         s_axis_aid_tvalid_i,
    output logic         s_axis_aid_tready_o,
    input  logic         s_axis_aid_tlast_i,

    output logic irq_o
);

  localparam int unsigned PadChannels = NumBanks * SlotsPerBank;

  logic rst_n;

  // Sample path
  logic [NumBands-1:0] cond_valid;
  logic [MaxBands-1:0] notch_event;
  iq4_t [MaxBands-1:0] cond_sample;
  sample_bus_t sample_bus;
  logic [SlotW-1:0] slot;
  logic slot_valid;
  logic timing_error;
  logic meas_latch;

  // Channel control and broadcasts
  cfg_req_t cfg_req;
  cfg_rsp_t cfg_rsp;
  cfg_rsp_t [NumBanks-1:0] bank_cfg_rsp;
  logic cmd_valid;
  chan_cmd_t cmd;
  logic update_valid;
  nco_update_t update;
  logic [MaxBands-1:0][CarrFreqW-1:0] band_if;

  // Per-bank copies. The wide ones are unpacked, so that the netlist names
  // every copy by its bank.
  sample_bus_t bank_bus_q[NumBanks];
  logic [SlotW-1:0] bank_slot_q[NumBanks];
  logic [NumBanks-1:0] bank_slot_valid_q;
  logic [NumBanks-1:0] bank_latch_q;
  cfg_req_t bank_cfg_req_q[NumBanks];
  logic [NumBanks-1:0] bank_cmd_valid_q;
  chan_cmd_t bank_cmd_q[NumBanks];
  logic [NumBanks-1:0] bank_update_valid_q;
  nco_update_t bank_update_q[NumBanks];

  // Bank outputs
  meas_shadow_t [PadChannels-1:0] shadow_pad;
  chan_status_t [PadChannels-1:0] status_pad;
  logic [PadChannels-1:0][LockStatusW-1:0] lock_status_pad;
  logic [NumChannels-1:0][LockStatusW-1:0] lock_status;
  logic [NumBanks-1:0] bank_dump_valid;
  epoch_dump_t [NumBanks-1:0] bank_dump;
  logic [NumBanks-1:0] bank_capture_valid;
  capture_t [NumBanks-1:0] bank_capture;
  logic [NumBanks-1:0] update_late;
  logic [NumBanks-1:0] update_stale;
  logic [NumBanks-1:0] start_late;

  // Code RAM
  logic [NumBanks-1:0] cram_req;
  cram_read_t [NumBanks-1:0] cram_read;
  logic [NumBanks-1:0] cram_gnt;
  logic [NumBanks-1:0] cram_rvalid;
  cram_rdata_t cram_rdata;
  logic acq_gnt;
  logic acq_rvalid;

  // Dumps and tracking
  logic dump_valid;
  logic dump_ready;
  epoch_dump_t dump;
  logic rec_valid;
  logic dump_overflow;
  logic stale_dump;
  logic mode_change;
  logic gain_limit;
  logic lock_event;

  // Measurements
  logic [NumIrq-1:0] meas_irq;

  // Aiding and handover
  logic aid_valid;
  aid_req_t aid_req;
  logic aid_ready;
  logic aid_accept;
  logic aid_drop;
  logic aid_jerk_valid;
  lgn_track_pkg::aid_jerk_t aid_jerk;
  logic capture_valid;
  capture_t capture;
  chan_t sync_chan;
  sync_view_t sync_view;
  logic handover_refused;

  // Host
  reg_req_t [NumRegPorts-1:0] unit_req;
  reg_rsp_t [NumRegPorts-1:0] unit_rsp;
  logic [NumIrq-1:0] irq_event_d, irq_event_q;
  logic [NumCounters-1:0][CountIncW-1:0] count_inc_d, count_inc_q;

  lgn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Input conditioning, one per band
  for (genvar b = 0; b < MaxBands; b++) begin : g_band
    if (b < NumBands) begin : g_cond
      lgn_input_cond #(
          .HasNotch(HasNotch)
      ) u_input_cond (
          .clk_i        (clk_i),
          .rst_ni       (rst_n),
          .strobe_i     (sample_strobe_i),
          .raw_i        (sample_i[b]),
          .valid_o      (cond_valid[b]),
          .sample_o     (cond_sample[b]),
          .notch_event_o(notch_event[b]),
          .reg_req_i    (unit_req[PortInputCondL1+b]),
          .reg_rsp_o    (unit_rsp[PortInputCondL1+b])
      );
    end else begin : g_absent
      // The region of a band that is not built is refused in the register block
      reg_req_t unused_cond_req;

      assign unused_cond_req = unit_req[PortInputCondL1+b];
      assign cond_sample[b] = '0;
      assign notch_event[b] = 1'b0;
      assign unit_rsp[PortInputCondL1+b] = '0;
    end
  end

  // Acquisition engine on the L1 samples of the sample bus. The region is
  // refused in the register block of a build without it.
  logic acq_done;
  logic acq_req;
  cram_read_t acq_read;

  if (HasAcq) begin : g_acq
    logic feed_valid_q;
    iq4_t feed_sample_q;
    sample_index_t feed_index_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        feed_valid_q <= 1'b0;
        feed_sample_q <= '0;
        feed_index_q <= '0;
      end else begin
        feed_valid_q <= slot_valid && slot == '0;
        if (slot_valid && slot == '0) begin
          feed_sample_q <= sample_bus.band[BandL1];
          feed_index_q  <= sample_bus.index;
        end
      end
    end

    lgn_acq u_acq (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .sample_valid_i(feed_valid_q),
        .sample_i      (feed_sample_q),
        .sample_index_i(feed_index_q),
        .if_l1_i       ($signed(band_if[BandL1])),
        .reg_req_i     (unit_req[PortAcq]),
        .reg_rsp_o     (unit_rsp[PortAcq]),
        .cram_req_o    (acq_req),
        .cram_read_o   (acq_read),
        .cram_gnt_i    (acq_gnt),
        .cram_rvalid_i (acq_rvalid),
        .cram_rdata_i  (cram_rdata),
        .done_o        (acq_done)
    );
  end else begin : g_no_acq
    reg_req_t unused_acq_req;
    logic unused_acq_port;
    assign unused_acq_req = unit_req[PortAcq];
    assign unused_acq_port = acq_gnt ^ acq_rvalid;
    assign unit_rsp[PortAcq] = '0;
    assign acq_req = 1'b0;
    assign acq_read = '0;
    assign acq_done = 1'b0;
  end

  lgn_sample_bus #(
      .NumBands(NumBands)
  ) u_sample_bus (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .strobe_i      (sample_strobe_i),
      .cond_valid_i  (cond_valid[0]),
      .cond_i        (cond_sample),
      .bus_o         (sample_bus),
      .slot_o        (slot),
      .slot_valid_o  (slot_valid),
      .timing_error_o(timing_error)
  );

  // Bank fan-out registers. The copies are equal, and synthesis would join
  // them into one register that drives every bank, so the block is kept.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < NumBanks; k++) begin
        bank_bus_q[k] <= '0;
        bank_slot_q[k] <= '0;
        bank_cfg_req_q[k] <= '0;
        bank_cmd_q[k] <= '0;
        bank_update_q[k] <= '0;
      end
      bank_slot_valid_q <= '0;
      bank_latch_q <= '0;
      bank_cmd_valid_q <= '0;
      bank_update_valid_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumBanks; k++) begin
        bank_bus_q[k] <= sample_bus;
        bank_slot_q[k] <= slot;
        bank_slot_valid_q[k] <= slot_valid;
        bank_latch_q[k] <= meas_latch;
        bank_cfg_req_q[k] <= cfg_req;
        bank_cmd_valid_q[k] <= cmd_valid;
        bank_update_valid_q[k] <= update_valid;
        if (cmd_valid) bank_cmd_q[k] <= cmd;
        if (update_valid) bank_update_q[k] <= update;
      end
    end
  end

  // Channel arrays padded to whole banks
  always_comb begin
    for (int unsigned c = 0; c < PadChannels; c++) begin
      if (c < NumChannels) lock_status_pad[c] = lock_status[c];
      else lock_status_pad[c] = '0;
    end
  end

  // Correlator banks
  for (genvar k = 0; k < NumBanks; k++) begin : g_bank
    lgn_corr_bank #(
        .BankIndex(k)
    ) u_corr_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .bus_i          (bank_bus_q[k]),
        .slot_i         (bank_slot_q[k]),
        .slot_valid_i   (bank_slot_valid_q[k]),
        .cfg_req_i      (bank_cfg_req_q[k]),
        .cfg_rsp_o      (bank_cfg_rsp[k]),
        .band_if_i      (band_if),
        .cmd_valid_i    (bank_cmd_valid_q[k]),
        .cmd_i          (bank_cmd_q[k]),
        .update_valid_i (bank_update_valid_q[k]),
        .update_i       (bank_update_q[k]),
        .meas_latch_i   (bank_latch_q[k]),
        .lock_status_i  (lock_status_pad[k*SlotsPerBank+:SlotsPerBank]),
        .shadow_o       (shadow_pad[k*SlotsPerBank+:SlotsPerBank]),
        .status_o       (status_pad[k*SlotsPerBank+:SlotsPerBank]),
        .dump_valid_o   (bank_dump_valid[k]),
        .dump_o         (bank_dump[k]),
        .capture_valid_o(bank_capture_valid[k]),
        .capture_o      (bank_capture[k]),
        .cram_req_o     (cram_req[k]),
        .cram_read_o    (cram_read[k]),
        .cram_gnt_i     (cram_gnt[k]),
        .cram_rvalid_i  (cram_rvalid[k]),
        .cram_rdata_i   (cram_rdata),
        .update_late_o  (update_late[k]),
        .update_stale_o (update_stale[k]),
        .start_late_o   (start_late[k])
    );
  end

  // Handover captures, at most one bank answers in a cycle
  always_comb begin
    capture_valid = |bank_capture_valid;
    capture = '0;
    for (int unsigned k = 0; k < NumBanks; k++) begin
      if (bank_capture_valid[k]) capture = capture | bank_capture[k];
    end
  end

  lgn_code_ram #(
      .NumBanks(NumBanks)
  ) u_code_ram (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .bank_req_i   (cram_req),
      .bank_read_i  (cram_read),
      .bank_gnt_o   (cram_gnt),
      .bank_rvalid_o(cram_rvalid),
      .bank_rdata_o (cram_rdata),
      .acq_req_i    (acq_req),
      .acq_read_i   (acq_read),
      .acq_gnt_o    (acq_gnt),
      .acq_rvalid_o (acq_rvalid),
      .reg_req_i    (unit_req[PortCodeRam]),
      .reg_rsp_o    (unit_rsp[PortCodeRam])
  );

  // Only the bank of the channel answers a configuration read, the others give zero
  always_comb begin
    cfg_rsp = '0;
    for (int unsigned k = 0; k < NumBanks; k++) cfg_rsp = cfg_rsp | bank_cfg_rsp[k];
  end

  lgn_dump_arb #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_dump_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .dump_valid_i(bank_dump_valid),
      .dump_i      (bank_dump),
      .dump_valid_o(dump_valid),
      .dump_o      (dump),
      .dump_ready_i(dump_ready),
      .rec_valid_o (rec_valid),
      .overflow_o  (dump_overflow)
  );

  lgn_tracking #(
      .NumChannels(NumChannels)
  ) u_tracking (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .dump_valid_i    (dump_valid),
      .dump_i          (dump),
      .dump_ready_o    (dump_ready),
      .cmd_valid_i     (cmd_valid),
      .cmd_i           (cmd),
      .aid_jerk_valid_i(aid_jerk_valid),
      .aid_jerk_i      (aid_jerk),
      .update_valid_o  (update_valid),
      .update_o        (update),
      .lock_status_o   (lock_status),
      .sync_chan_i     (sync_chan),
      .sync_view_o     (sync_view),
      .reg_req_i       (unit_req[PortTracking]),
      .reg_rsp_o       (unit_rsp[PortTracking]),
      .stale_dump_o    (stale_dump),
      .mode_change_o   (mode_change),
      .gain_limit_o    (gain_limit),
      .lock_event_o    (lock_event)
  );

  lgn_meas #(
      .NumChannels(NumChannels),
      .HasDma     (HasDma)
  ) u_meas (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .bus_i          (sample_bus),
      .slot_i         (slot),
      .slot_valid_i   (slot_valid),
      .meas_latch_o   (meas_latch),
      .shadow_i       (shadow_pad[NumChannels-1:0]),
      .rec_valid_i    (rec_valid),
      .dump_i         (dump),
      .reg_req_i      (unit_req[PortMeasDma]),
      .reg_rsp_o      (unit_rsp[PortMeasDma]),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .irq_event_o    (meas_irq)
  );

  lgn_chan_ctrl #(
      .NumChannels(NumChannels)
  ) u_chan_ctrl (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .reg_req_i  (unit_req[PortChannel]),
      .reg_rsp_o  (unit_rsp[PortChannel]),
      .cfg_req_o  (cfg_req),
      .cfg_rsp_i  (cfg_rsp),
      .cmd_valid_o(cmd_valid),
      .cmd_o      (cmd),
      .status_i   (status_pad[NumChannels-1:0]),
      .band_if_i  (band_if),
      .aid_valid_i(aid_valid),
      .aid_i      (aid_req),
      .aid_ready_o(aid_ready),
      .aid_accept_o(aid_accept),
      .aid_drop_o (aid_drop),
      .aid_jerk_valid_o(aid_jerk_valid),
      .aid_jerk_o (aid_jerk),
      .capture_valid_i(capture_valid),
      .capture_i  (capture),
      .sync_chan_o(sync_chan),
      .sync_view_i(sync_view),
      .handover_refused_o(handover_refused)
  );

  // Aiding stream, full build only. The compact build refuses the aiding region in
  // the register block.
  if (HasAiding) begin : g_aid
    lgn_aid_rx u_aid_rx (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .s_axis_tdata_i (s_axis_aid_tdata_i),
        .s_axis_tvalid_i(s_axis_aid_tvalid_i),
        .s_axis_tready_o(s_axis_aid_tready_o),
        .s_axis_tlast_i (s_axis_aid_tlast_i),
        .aid_valid_o    (aid_valid),
        .aid_o          (aid_req),
        .aid_ready_i    (aid_ready),
        .accept_i       (aid_accept),
        .idle_drop_i    (aid_drop),
        .reg_req_i      (unit_req[PortAid]),
        .reg_rsp_o      (unit_rsp[PortAid])
    );
  end else begin : g_no_aid
    reg_req_t unused_aid_req;
    logic unused_aid;

    assign unused_aid_req = unit_req[PortAid];
    assign unused_aid = ^{s_axis_aid_tdata_i, s_axis_aid_tvalid_i, s_axis_aid_tlast_i, aid_ready,
                          aid_accept};
    assign unit_rsp[PortAid] = '0;
    assign s_axis_aid_tready_o = 1'b0;
    assign aid_valid = 1'b0;
    assign aid_req = '0;
  end

  // Interrupt events and counter increments, registered once near the sources
  always_comb begin
    irq_event_d = '0;
    irq_event_d[IrqSampleTiming] = timing_error;
    irq_event_d[IrqDumpOverflow] = dump_overflow;
    irq_event_d[IrqUpdateLate] = |update_late;
    irq_event_d[IrqStartLate] = |start_late;
    for (int unsigned i = IrqMeasRecord; i <= IrqDumpRecordDrop; i++) irq_event_d[i] = meas_irq[i];
    irq_event_d[IrqRecordFifo] = meas_irq[IrqRecordFifo];
    irq_event_d[IrqModeChange] = mode_change;
    irq_event_d[IrqAcqDone] = acq_done;
    irq_event_d[IrqGainLimit] = gain_limit;
    irq_event_d[IrqLockEvent] = lock_event;
    irq_event_d[IrqNotch] = |notch_event;
    irq_event_d[IrqAidDrop] = aid_drop;
    irq_event_d[IrqHandoverRefused] = handover_refused;

    count_inc_d = '0;
    count_inc_d[CountSampleTiming] = CountIncW'(timing_error);
    count_inc_d[CountDumpOverflow] = CountIncW'(dump_overflow);
    count_inc_d[CountStaleDump] = CountIncW'(stale_dump);
    for (int unsigned k = 0; k < NumBanks; k++) begin
      count_inc_d[CountUpdateLate]  = count_inc_d[CountUpdateLate] + CountIncW'(update_late[k]);
      count_inc_d[CountStaleUpdate] = count_inc_d[CountStaleUpdate] + CountIncW'(update_stale[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      irq_event_q <= '0;
      count_inc_q <= '0;
    end else begin
      irq_event_q <= irq_event_d;
      count_inc_q <= count_inc_d;
    end
  end

  // Register slave
  if (HostApb) begin : g_apb
    lgn_regs_apb #(
        .NumChannels(NumChannels),
        .NumBands   (NumBands),
        .HasDma     (HasDma),
        .HasAiding  (HasAiding),
        .HasNotch   (HasNotch),
        .HasAcq     (HasAcq)
    ) u_regs_apb (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .s_apb_paddr_i  (s_apb_paddr_i),
        .s_apb_psel_i   (s_apb_psel_i),
        .s_apb_penable_i(s_apb_penable_i),
        .s_apb_pwrite_i (s_apb_pwrite_i),
        .s_apb_pwdata_i (s_apb_pwdata_i),
        .s_apb_pstrb_i  (s_apb_pstrb_i),
        .s_apb_pprot_i  (s_apb_pprot_i),
        .s_apb_pready_o (s_apb_pready_o),
        .s_apb_prdata_o (s_apb_prdata_o),
        .s_apb_pslverr_o(s_apb_pslverr_o),
        .unit_req_o     (unit_req),
        .unit_rsp_i     (unit_rsp),
        .irq_event_i    (irq_event_q),
        .count_inc_i    (count_inc_q),
        .irq_o          (irq_o),
        .sample_index_i (sample_bus.index),
        .band_if_o      (band_if)
    );

    // The AXI4-Lite port of the other build is left without a slave
    logic unused_axil;

    assign unused_axil = ^{s_axil_awaddr_i, s_axil_awprot_i, s_axil_awvalid_i, s_axil_wdata_i,
                           s_axil_wstrb_i, s_axil_wvalid_i, s_axil_bready_i, s_axil_araddr_i,
                           s_axil_arprot_i, s_axil_arvalid_i, s_axil_rready_i};
    assign s_axil_awready_o = 1'b0;
    assign s_axil_wready_o = 1'b0;
    assign s_axil_bresp_o = '0;
    assign s_axil_bvalid_o = 1'b0;
    assign s_axil_arready_o = 1'b0;
    assign s_axil_rdata_o = '0;
    assign s_axil_rresp_o = '0;
    assign s_axil_rvalid_o = 1'b0;
  end else begin : g_axil
    lgn_regs_axil #(
        .NumChannels(NumChannels),
        .NumBands   (NumBands),
        .HasDma     (HasDma),
        .HasAiding  (HasAiding),
        .HasNotch   (HasNotch),
        .HasAcq     (HasAcq)
    ) u_regs_axil (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .s_axil_awaddr_i (s_axil_awaddr_i),
        .s_axil_awprot_i (s_axil_awprot_i),
        .s_axil_awvalid_i(s_axil_awvalid_i),
        .s_axil_awready_o(s_axil_awready_o),
        .s_axil_wdata_i  (s_axil_wdata_i),
        .s_axil_wstrb_i  (s_axil_wstrb_i),
        .s_axil_wvalid_i (s_axil_wvalid_i),
        .s_axil_wready_o (s_axil_wready_o),
        .s_axil_bresp_o  (s_axil_bresp_o),
        .s_axil_bvalid_o (s_axil_bvalid_o),
        .s_axil_bready_i (s_axil_bready_i),
        .s_axil_araddr_i (s_axil_araddr_i),
        .s_axil_arprot_i (s_axil_arprot_i),
        .s_axil_arvalid_i(s_axil_arvalid_i),
        .s_axil_arready_o(s_axil_arready_o),
        .s_axil_rdata_o  (s_axil_rdata_o),
        .s_axil_rresp_o  (s_axil_rresp_o),
        .s_axil_rvalid_o (s_axil_rvalid_o),
        .s_axil_rready_i (s_axil_rready_i),
        .unit_req_o      (unit_req),
        .unit_rsp_i      (unit_rsp),
        .irq_event_i     (irq_event_q),
        .count_inc_i     (count_inc_q),
        .irq_o           (irq_o),
        .sample_index_i  (sample_bus.index),
        .band_if_o       (band_if)
    );

    // The APB port of the other build is left without a slave
    logic unused_apb;

    assign unused_apb = ^{s_apb_paddr_i, s_apb_psel_i, s_apb_penable_i, s_apb_pwrite_i,
                          s_apb_pwdata_i, s_apb_pstrb_i, s_apb_pprot_i};
    assign s_apb_pready_o = 1'b0;
    assign s_apb_prdata_o = '0;
    assign s_apb_pslverr_o = 1'b0;
  end

  `LGN_ASSERT(a_cond_aligned, cond_valid == {NumBands{cond_valid[0]}}, clk_i, rst_n)
  `LGN_ASSERT_NEVER(a_cmd_update_chan, cmd_valid && (32'(cmd.chan) >= NumChannels), clk_i, rst_n)
  `LGN_ASSERT_NEVER(a_update_chan, update_valid && (32'(update.chan) >= NumChannels), clk_i, rst_n)
  `LGN_ASSERT_KNOWN(a_broadcast_known, {cmd_valid, update_valid, dump_valid}, clk_i, rst_n)
  `LGN_ASSERT(a_one_capture, $onehot0(bank_capture_valid), clk_i, rst_n)
  `LGN_ASSERT_STABLE(a_dump_stable, dump_valid, dump_ready, dump, clk_i, rst_n)

endmodule
