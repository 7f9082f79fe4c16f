+incdir+rtl
+incdir+dv/tracking
+incdir+dv/common
rtl/lgn_pkg.sv
rtl/lgn_discrim_pkg.sv
rtl/lgn_fifo.sv
rtl/lgn_cordic_vec.sv
rtl/lgn_divider.sv
rtl/lgn_discrim.sv
dv/tracking/trk_plant_pkg.sv
dv/tracking/trk_model_pkg.sv
dv/tracking/tb_discrim.sv
