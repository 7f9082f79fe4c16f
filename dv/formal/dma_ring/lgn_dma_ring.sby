[tasks]
prove

[options]
mode prove
depth 4
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I rtl -I . rtl/lgn_pkg.sv rtl/lgn_meas_pkg.sv rtl/lgn_fifo.sv rtl/lgn_dma_ring.sv lgn_builder_formal.sv lgn_dma_ring_props.sv lgn_dma_ring_formal.sv --top lgn_dma_ring_formal
prep -top lgn_dma_ring_formal

[files]
rtl/lgn_pkg.sv ../../../rtl/lgn_pkg.sv
rtl/lgn_meas_pkg.sv ../../../rtl/lgn_meas_pkg.sv
rtl/lgn_fifo.sv ../../../rtl/lgn_fifo.sv
rtl/lgn_dma_ring.sv ../../../rtl/lgn_dma_ring.sv
rtl/lgn_assert.svh ../../../rtl/lgn_assert.svh
lgn_prop.svh ../lgn_prop.svh
lgn_builder_formal.sv ../lgn_builder_formal.sv
lgn_dma_ring_props.sv
lgn_dma_ring_formal.sv
