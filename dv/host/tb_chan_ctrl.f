+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_host_pkg.sv
rtl/lgn_bank_pkg.sv
rtl/lgn_bank_cfg.sv
rtl/lgn_chan_ctrl.sv
dv/host/tb_chan_ctrl.sv
