+incdir+rtl
+incdir+dv/host
rtl/lgn_pkg.sv
rtl/lgn_host_pkg.sv
rtl/lgn_bank_pkg.sv
rtl/lgn_track_pkg.sv
-f rtl/lgn_ram.f
rtl/lgn_bank_cfg.sv
rtl/lgn_aid_scale.sv
rtl/lgn_serial_rem.sv
rtl/lgn_aid_cmd.sv
rtl/lgn_handover.sv
rtl/lgn_chan_store.sv
rtl/lgn_chan_access.sv
rtl/lgn_chan_issue.sv
rtl/lgn_chan_ctrl.sv
dv/host/tb_chan_ctrl.sv
