+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_track_pkg.sv
rtl/lgn_gain_pkg.sv
rtl/lgn_gain_table_pkg.sv
rtl/lgn_gain_fpu.sv
dv/gain/tb_gain_math.sv
