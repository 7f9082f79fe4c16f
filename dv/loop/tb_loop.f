-f rtl/lgn_tracking.f
dv/loop/tb_loop.sv
