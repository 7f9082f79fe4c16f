-f rtl/lgn_core.f
rtl/lgn_gnss_top.sv
