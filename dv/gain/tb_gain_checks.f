-f dv/gain/lgn_gain.f
dv/gain/gain_model_pkg.sv
dv/gain/tb_gain_checks.sv
