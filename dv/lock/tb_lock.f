-f dv/lock/lgn_lock.f
+incdir+dv/lock
dv/lock/tb_lock.sv
