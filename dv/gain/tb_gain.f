-f dv/gain/lgn_gain.f
+incdir+dv/formal
dv/formal/gain_gen/lgn_gain_gen_props.sv
+incdir+dv/gain
dv/gain/gain_model_pkg.sv
dv/gain/tb_gain.sv
