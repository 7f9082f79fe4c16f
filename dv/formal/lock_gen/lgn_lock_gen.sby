[tasks]
prove

[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I rtl -I . --blackboxed-module lgn_lock_presence --blackboxed-module lgn_lock_margin --blackboxed-module lgn_ram_sp --blackboxed-module lgn_lock_hold --blackboxed-module lgn_lock_peak --blackboxed-module lgn_lock_cn0 --blackboxed-module lgn_lock_terms --blackboxed-module lgn_lock_window --blackboxed-module lgn_lock_hist --blackboxed-module lgn_lock_regs rtl/lgn_pkg.sv rtl/lgn_track_pkg.sv rtl/lgn_lock_pkg.sv rtl/macros/fakeram_model.sv rtl/macros/fakeram7_64x256.sv rtl/lgn_ram_macro.sv rtl/lgn_ram_sp.sv rtl/lgn_fifo.sv rtl/lgn_lock_hold.sv rtl/lgn_lock_peak.sv rtl/lgn_lock_cn0.sv rtl/lgn_multiplier.sv rtl/lgn_lock_terms.sv rtl/lgn_lock_window.sv rtl/lgn_lock_hist.sv rtl/lgn_lock_sec.sv rtl/lgn_lock_epoch.sv rtl/lgn_mode.sv rtl/lgn_lock_margin.sv rtl/lgn_lock_presence.sv rtl/lgn_lock_regs.sv rtl/lgn_lock.sv lgn_lock_gen_props.sv lgn_lock_gen_formal.sv --top lgn_lock_gen_formal
prep -top lgn_lock_gen_formal
cutpoint -blackbox

[files]
rtl/lgn_pkg.sv ../../../rtl/lgn_pkg.sv
rtl/lgn_track_pkg.sv ../../../rtl/lgn_track_pkg.sv
rtl/lgn_lock_pkg.sv ../../../rtl/lgn_lock_pkg.sv
rtl/macros/fakeram_model.sv ../../../rtl/macros/fakeram_model.sv
rtl/macros/fakeram7_64x256.sv ../../../rtl/macros/fakeram7_64x256.sv
rtl/lgn_ram_macro.sv ../../../rtl/lgn_ram_macro.sv
rtl/lgn_ram_sp.sv ../../../rtl/lgn_ram_sp.sv
rtl/lgn_fifo.sv ../../../rtl/lgn_fifo.sv
rtl/lgn_lock_hold.sv ../../../rtl/lgn_lock_hold.sv
rtl/lgn_lock_peak.sv ../../../rtl/lgn_lock_peak.sv
rtl/lgn_lock_cn0.sv ../../../rtl/lgn_lock_cn0.sv
rtl/lgn_multiplier.sv ../../../rtl/lgn_multiplier.sv
rtl/lgn_lock_terms.sv ../../../rtl/lgn_lock_terms.sv
rtl/lgn_lock_window.sv ../../../rtl/lgn_lock_window.sv
rtl/lgn_lock_hist.sv ../../../rtl/lgn_lock_hist.sv
rtl/lgn_lock_sec.sv ../../../rtl/lgn_lock_sec.sv
rtl/lgn_lock_epoch.sv ../../../rtl/lgn_lock_epoch.sv
rtl/lgn_mode.sv ../../../rtl/lgn_mode.sv
rtl/lgn_lock_margin.sv ../../../rtl/lgn_lock_margin.sv
rtl/lgn_lock_presence.sv ../../../rtl/lgn_lock_presence.sv
rtl/lgn_lock_regs.sv ../../../rtl/lgn_lock_regs.sv
rtl/lgn_lock.sv ../../../rtl/lgn_lock.sv
rtl/lgn_assert.svh ../../../rtl/lgn_assert.svh
lgn_prop.svh ../lgn_prop.svh
lgn_lock_gen_props.sv ../../lock/lgn_lock_gen_props.sv
lgn_lock_gen_formal.sv
