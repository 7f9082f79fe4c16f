+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_fifo.sv
rtl/lgn_aid_rx.sv
dv/aid/tb_aid_rx.sv
