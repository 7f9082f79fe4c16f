+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_track_pkg.sv
rtl/lgn_lock_pkg.sv
rtl/macros/fakeram_model.sv
rtl/macros/fakeram7_64x256.sv
rtl/lgn_ram_macro.sv
rtl/lgn_ram_sp.sv
rtl/lgn_fifo.sv
rtl/lgn_lock_hold.sv
rtl/lgn_lock_peak.sv
rtl/lgn_lock_cn0.sv
rtl/lgn_lock_presence.sv
rtl/lgn_multiplier.sv
rtl/lgn_lock_terms.sv
rtl/lgn_lock_window.sv
rtl/lgn_lock_hist.sv
rtl/lgn_lock_sec.sv
rtl/lgn_lock_epoch.sv
rtl/lgn_lock_margin.sv
rtl/lgn_mode.sv
rtl/lgn_lock_regs.sv
rtl/lgn_lock.sv
