+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_notch_pkg.sv
rtl/lgn_multiplier.sv
rtl/lgn_notch.sv
rtl/lgn_notch_pair.sv
