[tasks]
prove

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL -I rtl -I . rtl/lgn_pkg.sv rtl/lgn_meas_pkg.sv rtl/lgn_ram_sp.sv rtl/lgn_record_fifo.sv lgn_builder_formal.sv lgn_record_fifo_props.sv lgn_record_fifo_formal.sv --top lgn_record_fifo_formal
prep -top lgn_record_fifo_formal

[files]
rtl/lgn_pkg.sv ../../../rtl/lgn_pkg.sv
rtl/lgn_meas_pkg.sv ../../../rtl/lgn_meas_pkg.sv
rtl/lgn_ram_sp.sv ../../../rtl/lgn_ram_sp.sv
rtl/lgn_record_fifo.sv ../../../rtl/lgn_record_fifo.sv
rtl/lgn_assert.svh ../../../rtl/lgn_assert.svh
lgn_prop.svh ../lgn_prop.svh
lgn_builder_formal.sv ../lgn_builder_formal.sv
lgn_record_fifo_props.sv
lgn_record_fifo_formal.sv
