+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_meas_pkg.sv
rtl/macros/fakeram_model.sv
rtl/macros/fakeram7_256x256.sv
rtl/lgn_ram_macro.sv
rtl/lgn_ram_sp.sv
rtl/lgn_record_fifo.sv
+incdir+dv/formal
dv/formal/record_fifo/lgn_record_fifo_props.sv
dv/meas/tb_record_fifo.sv
