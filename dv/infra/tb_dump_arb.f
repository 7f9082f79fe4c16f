+incdir+rtl
rtl/lgn_pkg.sv
-f rtl/lgn_ram.f
rtl/lgn_fifo_ram.sv
rtl/lgn_dump_arb.sv
dv/formal/dump_arb/lgn_dump_arb_sva.sv
dv/infra/tb_dump_arb.sv
