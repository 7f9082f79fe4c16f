#!/usr/bin/env bash
# Synthesizes a top (the full one by default) and prints the worst slack per unit.
# Usage: synth.sh OUTDIR [TOP FILELIST]
set -euo pipefail
out=$1; top=${2:-lgn_gnss_top}; flist=${3:-rtl/lgn_gnss_top.f}
mkdir -p "$out"
TMPDIR=/tmp gatesyn tools/synth.tcl "$top" "$flist" syn/constraints.sdc "$out" 2>&1 | tee "$out/synth.log"
grep -q "^wns " "$out/synth.log" || { echo "synthesis left no timing summary"; exit 1; }
python3 tools/slack_by_unit.py "$out/synth.log" | tee "$out/slack_by_unit.txt"
# The per-bank copies and the broadcast tree must survive as separate registers
python3 tools/check_copies.py "$out/$top.v" "$top" syn/kept_copies.txt | tee "$out/copies.txt"
