[tasks]
prove

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I rtl rtl/lgn_pkg.sv rtl/lgn_fifo.sv rtl/lgn_aid_rx.sv lgn_aid_rx_formal.sv --top lgn_aid_rx_formal
prep -top lgn_aid_rx_formal

[files]
rtl/lgn_pkg.sv ../../../rtl/lgn_pkg.sv
rtl/lgn_fifo.sv ../../../rtl/lgn_fifo.sv
rtl/lgn_aid_rx.sv ../../../rtl/lgn_aid_rx.sv
rtl/lgn_assert.svh ../../../rtl/lgn_assert.svh
lgn_aid_rx_formal.sv
