+incdir+rtl
rtl/lgn_pkg.sv
-f rtl/lgn_ram.f
rtl/lgn_fifo.sv
rtl/lgn_fifo_ram.sv
dv/infra/ram_1r1w_driver.sv
dv/infra/fifo_ram_driver.sv
dv/infra/tb_ram_1r1w.sv
