+incdir+rtl
+incdir+dv/common
rtl/lgn_pkg.sv
dv/common/lgn_axil_if.sv
dv/common/lgn_axi_if.sv
dv/common/lgn_dv_pkg.sv
dv/top/tb_model.sv
