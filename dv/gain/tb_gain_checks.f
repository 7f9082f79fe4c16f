-f dv/gain/lgn_gain.f
dv/gain/tb_gain_checks.sv
