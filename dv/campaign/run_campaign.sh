#!/bin/sh
# Builds the campaign testbench and runs the campaigns named, or all of them.
# Usage: run_campaign.sh BUILD_DIR JOBS SEEDS [CAMPAIGN ...]
set -e
build=$1
jobs=$2
seeds=$3
shift 3
mkdir -p "$build/campaign"
verilator --binary -j "$jobs" -O3 --top-module tb_campaign -f dv/campaign/tb_campaign.f \
  -Wno-fatal -Wno-lint -Wno-style --Mdir "$build/campaign/obj" -o tb_campaign
"$build/campaign/obj/tb_campaign" +SCENARIO=jitter +OUT="$build/campaign/jitter.csv" | tee "$build/campaign/jitter.log"
grep -q "TEST PASSED" "$build/campaign/jitter.log"
python3 dv/campaign/campaign.py "$build/campaign/obj/tb_campaign" "$build/campaign/results" "$@" \
  --seeds "$seeds" --jobs "$jobs"
python3 dv/campaign/summarize.py "$build/campaign/results" "$@" > "$build/campaign/summary.rst"
echo "tables in $build/campaign/summary.rst"
