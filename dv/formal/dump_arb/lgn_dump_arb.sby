[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I rtl rtl/lgn_pkg.sv rtl/lgn_fifo.sv rtl/lgn_dump_arb.sv lgn_dump_arb_formal.sv --top lgn_dump_arb_formal
prep -top lgn_dump_arb_formal

[files]
rtl/lgn_pkg.sv ../../../rtl/lgn_pkg.sv
rtl/lgn_fifo.sv ../../../rtl/lgn_fifo.sv
rtl/lgn_dump_arb.sv ../../../rtl/lgn_dump_arb.sv
rtl/lgn_assert.svh ../../../rtl/lgn_assert.svh
lgn_dump_arb_formal.sv
