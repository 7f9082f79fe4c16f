-f dv/lock/lgn_lock.f
+incdir+dv/lock
+incdir+dv/formal
dv/lock/lgn_lock_gen_props.sv
dv/lock/tb_lock.sv
