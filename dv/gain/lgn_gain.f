+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_track_pkg.sv
rtl/lgn_gain_pkg.sv
rtl/lgn_gain_table_pkg.sv
rtl/lgn_gain_ucode_pkg.sv
rtl/lgn_gain_fpu.sv
rtl/lgn_gain_quant.sv
rtl/lgn_gain_seq.sv
rtl/lgn_gain_regs.sv
rtl/lgn_gain.sv
