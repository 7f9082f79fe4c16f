+incdir+rtl
+incdir+dv/tracking
rtl/lgn_pkg.sv
rtl/lgn_discrim_pkg.sv
rtl/lgn_track_pkg.sv
rtl/macros/fakeram_model.sv
rtl/macros/fakeram7_64x256.sv
rtl/lgn_ram_macro.sv
rtl/lgn_ram_sp.sv
rtl/lgn_fifo.sv
rtl/lgn_cordic_vec.sv
rtl/lgn_divider.sv
rtl/lgn_discrim.sv
rtl/lgn_epoch_sum.sv
rtl/lgn_estimator.sv
rtl/lgn_loop_engine.sv
rtl/lgn_track_regs.sv
rtl/lgn_tracking.sv
dv/tracking/trk_plant_pkg.sv
dv/tracking/trk_model_pkg.sv
dv/gain/gain_model_pkg.sv
dv/tracking/trk_probe_pkg.sv
dv/tracking/tb_tracking.sv
