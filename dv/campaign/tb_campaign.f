+incdir+rtl
+incdir+dv/tracking
+incdir+dv/common
rtl/lgn_pkg.sv
dv/tracking/trk_plant_pkg.sv
dv/tracking/trk_model_pkg.sv
dv/tracking/trk_adaptive_pkg.sv
dv/campaign/tb_campaign.sv
