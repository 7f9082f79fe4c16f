[tasks]
prove

[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I rtl -I . --blackboxed-module lgn_gain_seq --blackboxed-module lgn_gain_regs rtl/lgn_pkg.sv rtl/lgn_track_pkg.sv rtl/lgn_gain_pkg.sv rtl/lgn_gain_table_pkg.sv rtl/lgn_gain_ucode_pkg.sv rtl/lgn_gain_fpu.sv rtl/lgn_gain_quant.sv rtl/lgn_gain_seq.sv rtl/lgn_gain_regs.sv rtl/lgn_gain.sv lgn_gain_gen_props.sv lgn_gain_gen_formal.sv --top lgn_gain_gen_formal
prep -top lgn_gain_gen_formal
cutpoint -blackbox

[files]
rtl/lgn_pkg.sv ../../../rtl/lgn_pkg.sv
rtl/lgn_track_pkg.sv ../../../rtl/lgn_track_pkg.sv
rtl/lgn_gain_pkg.sv ../../../rtl/lgn_gain_pkg.sv
rtl/lgn_gain_table_pkg.sv ../../../rtl/lgn_gain_table_pkg.sv
rtl/lgn_gain_ucode_pkg.sv ../../../rtl/lgn_gain_ucode_pkg.sv
rtl/lgn_gain_fpu.sv ../../../rtl/lgn_gain_fpu.sv
rtl/lgn_gain_quant.sv ../../../rtl/lgn_gain_quant.sv
rtl/lgn_gain_seq.sv ../../../rtl/lgn_gain_seq.sv
rtl/lgn_gain_regs.sv ../../../rtl/lgn_gain_regs.sv
rtl/lgn_gain.sv ../../../rtl/lgn_gain.sv
rtl/lgn_assert.svh ../../../rtl/lgn_assert.svh
lgn_prop.svh ../lgn_prop.svh
lgn_gain_gen_props.sv
lgn_gain_gen_formal.sv
