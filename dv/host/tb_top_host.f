-f rtl/lgn_gnss_top.f
dv/host/tb_top_host.sv
