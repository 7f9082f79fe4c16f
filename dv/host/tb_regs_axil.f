+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_host_pkg.sv
rtl/lgn_regs_global.sv
rtl/lgn_regs_axil.sv
+incdir+dv/formal
dv/formal/regs/lgn_regs_global_props.sv
dv/host/tb_regs_axil.sv
