-f dv/gain/lgn_gain.f
+incdir+dv/gain
dv/gain/gain_model_pkg.sv
dv/gain/tb_gain.sv
