-f dv/gain/lgn_gain.f
+incdir+dv/formal
+incdir+dv/gain
dv/formal/gain_gen/lgn_gain_gen_props.sv
dv/tracking/trk_model_pkg.sv
dv/tracking/trk_adaptive_pkg.sv
dv/gain/gain_ref_pkg.sv
dv/gain/gain_model_pkg.sv
dv/gain/tb_gain_checks.sv
