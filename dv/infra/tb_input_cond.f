+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_notch_pkg.sv
rtl/lgn_multiplier.sv
rtl/lgn_notch.sv
rtl/lgn_notch_pair.sv
rtl/lgn_input_cond.sv
dv/infra/tb_input_cond.sv
