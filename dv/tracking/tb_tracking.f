-f rtl/lgn_tracking.f
+incdir+dv/tracking
+incdir+dv/common
+incdir+dv/formal
dv/formal/loop_gen/lgn_loop_gen_props.sv
dv/tracking/trk_plant_pkg.sv
dv/tracking/trk_model_pkg.sv
dv/tracking/trk_adaptive_pkg.sv
dv/gain/gain_ref_pkg.sv
dv/gain/gain_model_pkg.sv
dv/tracking/trk_adaptive_pkg.sv
dv/tracking/trk_lockstep_pkg.sv
dv/tracking/trk_probe_pkg.sv
dv/tracking/tb_tracking.sv
