+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_sample_bus.sv
dv/infra/tb_sample_bus.sv
