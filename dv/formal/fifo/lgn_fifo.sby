[tasks]
prove

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I rtl rtl/lgn_fifo.sv lgn_fifo_formal.sv --top lgn_fifo_formal
prep -top lgn_fifo_formal

[files]
rtl/lgn_fifo.sv ../../../rtl/lgn_fifo.sv
rtl/lgn_assert.svh ../../../rtl/lgn_assert.svh
lgn_fifo_formal.sv
