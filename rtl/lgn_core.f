+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_notch_pkg.sv
rtl/lgn_host_pkg.sv
rtl/lgn_bank_pkg.sv
rtl/lgn_meas_pkg.sv
rtl/lgn_discrim_pkg.sv
rtl/lgn_track_pkg.sv
rtl/lgn_lock_pkg.sv
rtl/lgn_gain_pkg.sv
rtl/lgn_gain_table_pkg.sv
rtl/lgn_gain_ucode_pkg.sv
rtl/lgn_acq_pkg.sv
rtl/macros/fakeram_model.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeregfile_model.sv
rtl/macros/fakeregfile_32x46.sv
rtl/lgn_ram_macro.sv
rtl/lgn_ram_sp.sv
rtl/lgn_ram_1r1w.sv
rtl/lgn_fifo.sv
rtl/lgn_fifo_ram.sv
rtl/lgn_rst_sync.sv
rtl/lgn_multiplier.sv
rtl/lgn_notch.sv
rtl/lgn_notch_pair.sv
rtl/lgn_input_cond.sv
rtl/lgn_sample_bus.sv
rtl/lgn_code_ram.sv
rtl/lgn_wipe_table.sv
rtl/lgn_nco.sv
rtl/lgn_code_gen.sv
rtl/lgn_replica.sv
rtl/lgn_corr_acc.sv
rtl/lgn_bank_pending.sv
rtl/lgn_bank_stage1.sv
rtl/lgn_bank_stage2.sv
rtl/lgn_bank_cfg.sv
rtl/lgn_bank_fetch.sv
rtl/lgn_corr_bank.sv
rtl/lgn_dump_arb.sv
rtl/lgn_cordic_vec.sv
rtl/lgn_divider.sv
rtl/lgn_discrim.sv
rtl/lgn_sum_fll.sv
rtl/lgn_epoch_sum.sv
rtl/lgn_estimator.sv
rtl/lgn_loop_starts.sv
rtl/lgn_loop_engine.sv
rtl/lgn_track_regs.sv
rtl/lgn_track_sync.sv
rtl/lgn_gain_fpu.sv
rtl/lgn_gain_quant.sv
rtl/lgn_gain_seq.sv
rtl/lgn_gain_regs.sv
rtl/lgn_gain.sv
rtl/lgn_lock_hold.sv
rtl/lgn_lock_peak.sv
rtl/lgn_lock_cn0.sv
rtl/lgn_lock_presence.sv
rtl/lgn_lock_terms.sv
rtl/lgn_lock_window.sv
rtl/lgn_lock_hist.sv
rtl/lgn_lock_sec.sv
rtl/lgn_lock_epoch.sv
rtl/lgn_lock_margin.sv
rtl/lgn_mode.sv
rtl/lgn_lock_regs.sv
rtl/lgn_lock.sv
rtl/lgn_tracking.sv
rtl/lgn_timebase.sv
rtl/lgn_record_builder.sv
rtl/lgn_dma_ring.sv
rtl/lgn_record_fifo.sv
rtl/lgn_meas.sv
rtl/lgn_acq_regs.sv
rtl/lgn_acq_capture.sv
rtl/lgn_acq_replica.sv
rtl/lgn_acq_search.sv
rtl/lgn_acq_lanes.sv
rtl/lgn_acq_power.sv
rtl/lgn_acq_peak.sv
rtl/lgn_acq.sv
rtl/lgn_regs_global.sv
rtl/lgn_regs_axil.sv
rtl/lgn_regs_apb.sv
rtl/lgn_aid_scale.sv
rtl/lgn_serial_rem.sv
rtl/lgn_aid_cmd.sv
rtl/lgn_handover.sv
rtl/lgn_chan_store.sv
rtl/lgn_chan_access.sv
rtl/lgn_chan_issue.sv
rtl/lgn_chan_ctrl.sv
rtl/lgn_aid_rx.sv
rtl/lgn_core.sv
