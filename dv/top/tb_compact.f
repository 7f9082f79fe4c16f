-f rtl/lgn_gnss_compact_top.f
+incdir+dv/common
dv/common/lgn_axil_if.sv
dv/common/lgn_axi_if.sv
dv/common/lgn_dv_pkg.sv
dv/top/tb_compact.sv
