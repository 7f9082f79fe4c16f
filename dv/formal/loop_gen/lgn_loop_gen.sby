[tasks]
prove

[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I rtl -I . --blackboxed-module lgn_multiplier --blackboxed-module lgn_discrim --blackboxed-module lgn_ram_sp rtl/lgn_pkg.sv rtl/lgn_discrim_pkg.sv rtl/lgn_track_pkg.sv rtl/macros/fakeram_model.sv rtl/macros/fakeram7_64x256.sv rtl/lgn_ram_macro.sv rtl/lgn_ram_sp.sv rtl/lgn_fifo.sv rtl/lgn_cordic_vec.sv rtl/lgn_divider.sv rtl/lgn_discrim.sv rtl/lgn_multiplier.sv rtl/lgn_sum_fll.sv rtl/lgn_epoch_sum.sv rtl/lgn_estimator.sv rtl/lgn_loop_starts.sv rtl/lgn_loop_engine.sv lgn_loop_gen_props.sv lgn_loop_gen_formal.sv --top lgn_loop_gen_formal
prep -top lgn_loop_gen_formal
cutpoint -blackbox

[files]
rtl/lgn_pkg.sv ../../../rtl/lgn_pkg.sv
rtl/lgn_discrim_pkg.sv ../../../rtl/lgn_discrim_pkg.sv
rtl/lgn_track_pkg.sv ../../../rtl/lgn_track_pkg.sv
rtl/macros/fakeram_model.sv ../../../rtl/macros/fakeram_model.sv
rtl/macros/fakeram7_64x256.sv ../../../rtl/macros/fakeram7_64x256.sv
rtl/lgn_ram_macro.sv ../../../rtl/lgn_ram_macro.sv
rtl/lgn_ram_sp.sv ../../../rtl/lgn_ram_sp.sv
rtl/lgn_fifo.sv ../../../rtl/lgn_fifo.sv
rtl/lgn_cordic_vec.sv ../../../rtl/lgn_cordic_vec.sv
rtl/lgn_divider.sv ../../../rtl/lgn_divider.sv
rtl/lgn_discrim.sv ../../../rtl/lgn_discrim.sv
rtl/lgn_multiplier.sv ../../../rtl/lgn_multiplier.sv
rtl/lgn_sum_fll.sv ../../../rtl/lgn_sum_fll.sv
rtl/lgn_epoch_sum.sv ../../../rtl/lgn_epoch_sum.sv
rtl/lgn_estimator.sv ../../../rtl/lgn_estimator.sv
rtl/lgn_loop_starts.sv ../../../rtl/lgn_loop_starts.sv
rtl/lgn_loop_engine.sv ../../../rtl/lgn_loop_engine.sv
rtl/lgn_assert.svh ../../../rtl/lgn_assert.svh
lgn_prop.svh ../lgn_prop.svh
lgn_loop_gen_props.sv
lgn_loop_gen_formal.sv
