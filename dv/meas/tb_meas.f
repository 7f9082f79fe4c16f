+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_meas_pkg.sv
rtl/lgn_fifo.sv
rtl/macros/fakeram_model.sv
rtl/macros/fakeram7_256x256.sv
rtl/lgn_ram_macro.sv
rtl/lgn_ram_sp.sv
rtl/lgn_timebase.sv
rtl/lgn_record_builder.sv
rtl/lgn_dma_ring.sv
+incdir+dv/formal
dv/formal/dma_ring/lgn_dma_ring_props.sv
rtl/lgn_record_fifo.sv
rtl/lgn_meas.sv
dv/meas/meas_tb_pkg.sv
dv/meas/meas_axi_mem.sv
dv/meas/tb_meas.sv
