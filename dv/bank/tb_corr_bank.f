+incdir+rtl
+incdir+dv/formal
rtl/lgn_pkg.sv
rtl/lgn_bank_pkg.sv
rtl/lgn_wipe_table.sv
rtl/lgn_nco.sv
rtl/lgn_code_gen.sv
rtl/lgn_replica.sv
rtl/lgn_bank_cfg.sv
rtl/lgn_bank_fetch.sv
rtl/lgn_bank_pending.sv
rtl/lgn_bank_stage1.sv
rtl/lgn_bank_stage2.sv
rtl/lgn_corr_acc.sv
rtl/lgn_corr_bank.sv
dv/bank/bank_model_pkg.sv
dv/bank/tb_corr_bank.sv
dv/formal/corr_bank/lgn_corr_bank_props.sv
