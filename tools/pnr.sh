#!/usr/bin/env bash
# Synthesizes one layout unit with gatesyn and takes its netlist through the
# OpenROAD flow with laypnr, then checks the flow's reports.
# Usage: pnr.sh OUTDIR UNIT
set -uo pipefail
out=$1; unit=$2
here=$(pwd -P)
row=$(awk -v name="$unit" '$1 == name' syn/units.txt)
if [ -z "$row" ]; then echo "pnr: $unit is not in syn/units.txt"; exit 1; fi
read -r _ top parameters <<< "$row"
read -r -a parameters <<< "${parameters:-}"

mkdir -p "$out"
dir=$(cd "$out" && pwd -P)/$unit
rm -rf "$dir/flow"
mkdir -p "$dir/synth"
grep -v '/macros/' rtl/lgn_core.f > "$dir/sources.f"

# The stages are kept for the proof of the routed netlist. REUSE_NETLIST=1
# lays out the netlist of the last run again.
start=$SECONDS
if [ "${REUSE_NETLIST:-0}" = 1 ] && [ -s "$dir/synth/$top.v" ]; then
  echo "pnr: $unit reuses $dir/synth/$top.v"
  grep '^synthesis' "$dir/times.txt" > "$dir/times.new" 2> /dev/null
  mv "$dir/times.new" "$dir/times.txt"
else
  rm -rf "$dir/synth"
  SYNTH_THREADS=${SYNTH_THREADS:-${NUM_CORES:-4}} TMPDIR=/tmp gatesyn tools/synth.tcl "$top" "$dir/sources.f" \
    syn/constraints.sdc "$dir/synth" "$dir/synth/stages" "${parameters[@]}" > "$dir/synth.log" 2>&1
  rc=$?
  if [ $rc -ne 0 ] || [ ! -s "$dir/synth/$top.v" ]; then
    echo "pnr: $unit synthesis failed (exit $rc), see $dir/synth.log"; exit 1
  fi
  echo "synthesis $((SECONDS - start)) s" > "$dir/times.txt"
fi

# The flow takes the netlist as its synthesis result. make's -o keeps it from
# running synthesis again at every call.
results=$dir/flow/results/asap7/lourdes/$unit
mkdir -p "$results"
cp "$dir/synth/$top.v" "$results/1_2_yosys.v"
cp syn/constraints.sdc "$results/1_2_yosys.sdc"
start=$SECONDS
TMPDIR=/tmp make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/syn/config.mk" \
  WORK_HOME="$dir/flow" FLOW_VARIANT="$unit" DESIGN_NAME="$top" \
  OPENROAD_EXE="$(command -v laypnr)" SYNTH_NETLIST_FILES="$results/1_2_yosys.v" \
  NUM_CORES="${NUM_CORES:-4}" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish > "$dir/flow.log" 2>&1
rc=$?
echo "layout $((SECONDS - start)) s" >> "$dir/times.txt"
if [ $rc -ne 0 ]; then echo "pnr: $unit flow failed (exit $rc), see $dir/flow.log"; fi
python3 syn/check_layout.py "$dir/flow" "$unit" > "$dir/result.txt"
check=$?
cat "$dir/result.txt" "$dir/times.txt"
[ $rc -eq 0 ] && [ "$check" -eq 0 ]
