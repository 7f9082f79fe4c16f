-f rtl/lgn_gnss_compact_top.f
+incdir+dv/common
+incdir+dv/compact
dv/common/lgn_dv_clock.sv
dv/common/lgn_axil_if.sv
dv/common/lgn_axi_if.sv
dv/compact/lgn_apb_if.sv
dv/common/lgn_dv_pkg.sv
dv/compact/lgn_dv_compact_pkg.sv
dv/compact/tb_compact_build.sv
