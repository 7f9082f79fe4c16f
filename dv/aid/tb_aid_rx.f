+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_fifo.sv
rtl/lgn_aid_rx.sv
dv/formal/fifo/lgn_fifo_sva.sv
dv/formal/aid_rx/lgn_aid_rx_sva.sv
dv/aid/tb_aid_rx.sv
