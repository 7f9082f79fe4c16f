-f dv/tracking/tb_tracking.f
dv/tracking/trk_unit_probes.sv
