[tasks]
axil
apb

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
axil: read_slang -DSYNTHESIS -DFORMAL -I rtl -I . rtl/lgn_pkg.sv rtl/lgn_host_pkg.sv rtl/lgn_regs_global.sv rtl/lgn_regs_axil.sv lgn_regs_global_props.sv lgn_regs_formal.sv --top lgn_regs_formal -G Apb=0
apb: read_slang -DSYNTHESIS -DFORMAL -I rtl -I . rtl/lgn_pkg.sv rtl/lgn_host_pkg.sv rtl/lgn_regs_global.sv rtl/lgn_regs_apb.sv lgn_regs_global_props.sv lgn_regs_formal.sv --top lgn_regs_formal -G Apb=1
prep -top lgn_regs_formal

[files]
rtl/lgn_pkg.sv ../../../rtl/lgn_pkg.sv
rtl/lgn_host_pkg.sv ../../../rtl/lgn_host_pkg.sv
rtl/lgn_regs_global.sv ../../../rtl/lgn_regs_global.sv
rtl/lgn_regs_axil.sv ../../../rtl/lgn_regs_axil.sv
rtl/lgn_regs_apb.sv ../../../rtl/lgn_regs_apb.sv
rtl/lgn_assert.svh ../../../rtl/lgn_assert.svh
lgn_prop.svh ../lgn_prop.svh
lgn_regs_global_props.sv
lgn_regs_formal.sv
