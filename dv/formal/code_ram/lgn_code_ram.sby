[tasks]
prove

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL -I rtl -I . --blackboxed-module fakeram7_2048x39 rtl/lgn_pkg.sv rtl/macros/fakeram_model.sv rtl/macros/fakeram7_2048x39.sv rtl/lgn_ram_macro.sv rtl/lgn_ram_sp.sv rtl/lgn_code_ram.sv lgn_code_ram_props.sv lgn_code_ram_formal.sv --top lgn_code_ram_formal
prep -top lgn_code_ram_formal

[files]
rtl/lgn_pkg.sv ../../../rtl/lgn_pkg.sv
rtl/lgn_ram_sp.sv ../../../rtl/lgn_ram_sp.sv
rtl/lgn_ram_macro.sv ../../../rtl/lgn_ram_macro.sv
rtl/macros/fakeram_model.sv ../../../rtl/macros/fakeram_model.sv
rtl/macros/fakeram7_2048x39.sv ../../../rtl/macros/fakeram7_2048x39.sv
rtl/lgn_code_ram.sv ../../../rtl/lgn_code_ram.sv
rtl/lgn_assert.svh ../../../rtl/lgn_assert.svh
lgn_prop.svh ../lgn_prop.svh
lgn_code_ram_props.sv
lgn_code_ram_formal.sv
