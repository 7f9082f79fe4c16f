+incdir+rtl
+incdir+dv/common
+incdir+dv/notch
rtl/lgn_pkg.sv
rtl/lgn_notch_pkg.sv
rtl/lgn_multiplier.sv
rtl/lgn_notch.sv
rtl/lgn_notch_pair.sv
dv/common/lgn_axil_if.sv
dv/common/lgn_axi_if.sv
dv/common/lgn_dv_pkg.sv
dv/notch/tb_notch.sv
