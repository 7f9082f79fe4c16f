+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_fifo.sv
rtl/lgn_dump_arb.sv
dv/infra/tb_dump_arb.sv
