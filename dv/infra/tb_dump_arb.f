+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_fifo.sv
rtl/lgn_dump_arb.sv
dv/formal/dump_arb/lgn_dump_arb_sva.sv
dv/infra/tb_dump_arb.sv
