-f rtl/lgn_gnss_top.f
+incdir+dv/common
+incdir+dv/top
dv/common/lgn_axil_if.sv
dv/common/lgn_axi_if.sv
dv/common/lgn_axis_if.sv
dv/common/lgn_dv_pkg.sv
dv/acq/lgn_dv_acq_pkg.sv
dv/acq/lgn_acq_grid.c
dv/top/tb_top.sv
