-f rtl/lgn_tracking.f
+incdir+dv/formal
dv/formal/loop_gen/lgn_loop_gen_props.sv
dv/loop/tb_loop.sv
