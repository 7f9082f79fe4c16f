-f dv/lock/lgn_lock.f
dv/lock/tb_lock.sv
