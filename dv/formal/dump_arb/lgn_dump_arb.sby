[tasks]
control
order
overflow

[options]
mode prove
timeout 1800
order: depth 3
overflow: depth 3

[engines]
control: abc pdr
order: smtbmc yices
overflow: smtbmc yices

[script]
control: read_slang -DSYNTHESIS -I rtl rtl/lgn_pkg.sv rtl/lgn_ram_1r1w.sv rtl/lgn_fifo_ram.sv rtl/lgn_dump_arb.sv lgn_dump_arb_formal.sv --top lgn_dump_arb_formal -G Group=0
order: read_slang -DSYNTHESIS -I rtl rtl/lgn_pkg.sv rtl/lgn_ram_1r1w.sv rtl/lgn_fifo_ram.sv rtl/lgn_dump_arb.sv lgn_dump_arb_formal.sv --top lgn_dump_arb_formal -G Group=1
overflow: read_slang -DSYNTHESIS -I rtl rtl/lgn_pkg.sv rtl/lgn_ram_1r1w.sv rtl/lgn_fifo_ram.sv rtl/lgn_dump_arb.sv lgn_dump_arb_formal.sv --top lgn_dump_arb_formal -G Group=2
prep -top lgn_dump_arb_formal

[files]
rtl/lgn_pkg.sv ../../../rtl/lgn_pkg.sv
rtl/lgn_ram_1r1w.sv ../../../rtl/lgn_ram_1r1w.sv
rtl/lgn_fifo_ram.sv ../../../rtl/lgn_fifo_ram.sv
rtl/lgn_dump_arb.sv ../../../rtl/lgn_dump_arb.sv
rtl/lgn_assert.svh ../../../rtl/lgn_assert.svh
lgn_dump_arb_formal.sv
