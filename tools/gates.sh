#!/usr/bin/env bash
# Runs the compact build's synthesized netlist in Poppy with the kit's cell
# models and no timing: one top-level test, and the start from X.
# Usage: gates.sh OUTDIR
set -uo pipefail
out=$1
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
top=lgn_gnss_compact_top
netlist=$out/synth/$top.v
if [ ! -s "$netlist" ]; then
  tools/synth.sh "$out/synth" "$top" rtl/lgn_gnss_compact_top.f > /dev/null || {
    echo "gates: synthesis of $top failed, see $out/synth/synth.log"; exit 1; }
fi

# The netlist stands in for the RTL. The packages stay for the testbench, and
# the RAM macros keep their simulation models.
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
{
  echo "+incdir+rtl"
  grep -E '_pkg\.sv$|/macros/' rtl/lgn_core.f
  echo "$netlist"
  ls "$cells"/asap7sc7p5t_*_RVT_*.v
} > "$out/netlist.f"
for bench in tb_compact_build tb_compact_reset_x; do
  sed "s|^-f rtl/lgn_gnss_compact_top.f$|-f $out/netlist.f|" "dv/compact/$bench.f" > "$out/$bench.f"
  grep -q "^-f $out/netlist.f$" "$out/$bench.f" || { echo "gates: $bench.f does not name the RTL list"; exit 1; }
done

cat > "$out/gates.list" <<LIST
gates_compact_apb $out/tb_compact_build.f tb_compact_build +TEST=compact_apb -nospecify +TIME_LIMIT=3600
gates_reset_x $out/tb_compact_reset_x.f tb_compact_reset_x -nospecify +TIME_LIMIT=3600
LIST
tools/run_tests.sh poppy "$out/run" "${GATES_JOBS:-2}" "$out/gates.list"
