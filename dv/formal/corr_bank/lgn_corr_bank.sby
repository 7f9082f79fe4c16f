[tasks]
cut
full
stores

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
cut: read_slang -DSYNTHESIS -DFORMAL -DBANK_CUT -DBANK_CONTEXT_ONLY -I rtl -I . --blackboxed-module lgn_nco --blackboxed-module lgn_bank_stage1 --blackboxed-module lgn_bank_stage2 --blackboxed-module lgn_corr_acc rtl/lgn_pkg.sv rtl/lgn_bank_pkg.sv rtl/lgn_wipe_table.sv rtl/lgn_nco.sv rtl/lgn_code_gen.sv rtl/lgn_replica.sv rtl/lgn_bank_cfg.sv rtl/lgn_bank_fetch.sv rtl/lgn_bank_pending.sv rtl/lgn_bank_stage1.sv rtl/lgn_bank_stage2.sv rtl/lgn_corr_acc.sv rtl/lgn_corr_bank.sv lgn_corr_bank_props.sv lgn_corr_bank_formal.sv --top lgn_corr_bank_formal
stores: read_slang -DSYNTHESIS -DFORMAL -DBANK_CUT -DBANK_STORES_ONLY -I rtl -I . --blackboxed-module lgn_nco --blackboxed-module lgn_bank_stage1 --blackboxed-module lgn_bank_stage2 --blackboxed-module lgn_corr_acc rtl/lgn_pkg.sv rtl/lgn_bank_pkg.sv rtl/lgn_wipe_table.sv rtl/lgn_nco.sv rtl/lgn_code_gen.sv rtl/lgn_replica.sv rtl/lgn_bank_cfg.sv rtl/lgn_bank_fetch.sv rtl/lgn_bank_pending.sv rtl/lgn_bank_stage1.sv rtl/lgn_bank_stage2.sv rtl/lgn_corr_acc.sv rtl/lgn_corr_bank.sv lgn_corr_bank_props.sv lgn_corr_bank_formal.sv --top lgn_corr_bank_formal
full: read_slang -DSYNTHESIS -DFORMAL -DBANK_CONTEXT_ONLY -I rtl -I . rtl/lgn_pkg.sv rtl/lgn_bank_pkg.sv rtl/lgn_wipe_table.sv rtl/lgn_nco.sv rtl/lgn_code_gen.sv rtl/lgn_replica.sv rtl/lgn_bank_cfg.sv rtl/lgn_bank_fetch.sv rtl/lgn_bank_pending.sv rtl/lgn_bank_stage1.sv rtl/lgn_bank_stage2.sv rtl/lgn_corr_acc.sv rtl/lgn_corr_bank.sv lgn_corr_bank_props.sv lgn_corr_bank_formal.sv --top lgn_corr_bank_formal
prep -top lgn_corr_bank_formal
~full: cutpoint -blackbox

[files]
rtl/lgn_pkg.sv ../../../rtl/lgn_pkg.sv
rtl/lgn_bank_pkg.sv ../../../rtl/lgn_bank_pkg.sv
rtl/lgn_wipe_table.sv ../../../rtl/lgn_wipe_table.sv
rtl/lgn_nco.sv ../../../rtl/lgn_nco.sv
rtl/lgn_code_gen.sv ../../../rtl/lgn_code_gen.sv
rtl/lgn_replica.sv ../../../rtl/lgn_replica.sv
rtl/lgn_bank_cfg.sv ../../../rtl/lgn_bank_cfg.sv
rtl/lgn_bank_fetch.sv ../../../rtl/lgn_bank_fetch.sv
rtl/lgn_bank_pending.sv ../../../rtl/lgn_bank_pending.sv
rtl/lgn_bank_stage1.sv ../../../rtl/lgn_bank_stage1.sv
rtl/lgn_bank_stage2.sv ../../../rtl/lgn_bank_stage2.sv
rtl/lgn_corr_acc.sv ../../../rtl/lgn_corr_acc.sv
rtl/lgn_corr_bank.sv ../../../rtl/lgn_corr_bank.sv
rtl/lgn_assert.svh ../../../rtl/lgn_assert.svh
lgn_prop.svh ../lgn_prop.svh
lgn_corr_bank_props.sv
lgn_corr_bank_formal.sv
