-f rtl/lgn_gnss_compact_top.f
dv/common/lgn_dv_clock.sv
dv/compact/tb_compact_reset_x.sv
