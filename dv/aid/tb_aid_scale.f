+incdir+rtl
rtl/lgn_aid_scale.sv
dv/aid/tb_aid_scale.sv
