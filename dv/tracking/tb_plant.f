+incdir+rtl
+incdir+dv/tracking
+incdir+dv/common
rtl/lgn_pkg.sv
dv/tracking/trk_plant_pkg.sv
dv/tracking/tb_plant.sv
