+incdir+rtl
rtl/lgn_pkg.sv
rtl/lgn_discrim_pkg.sv
rtl/lgn_fifo.sv
rtl/lgn_cordic_vec.sv
rtl/lgn_divider.sv
rtl/lgn_discrim.sv
dv/discrim/tb_lgn_discrim.sv
