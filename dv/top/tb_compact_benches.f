--timescale 1ps/1ps
-f dv/compact/tb_compact_build.f
dv/top/tb_compact.sv
dv/top/tb_compact_benches.vlt
dv/top/tb_compact_benches.sv
