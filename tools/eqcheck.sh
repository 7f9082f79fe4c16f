#!/usr/bin/env bash
# Proves netlists of units of the core equivalent to their RTL with eqcheck.
# By default each unit is synthesized as its own top. With --routed PNRDIR the
# netlists are those that make pnr left in PNRDIR, one per layout unit of
# syn/units.txt.
# Usage: eqcheck.sh OUTDIR [UNIT[:PARAMETER=VALUE[,PARAMETER=VALUE]] ...]
#        eqcheck.sh --routed PNRDIR OUTDIR [LAYOUT_UNIT ...]
set -uo pipefail
routed=
if [ "${1:-}" = "--routed" ]; then
  routed=$(cd "$2" && pwd -P) || exit 1
  shift 2
fi
out=$1; shift
units=("$@")
if [ -n "$routed" ] && [ ${#units[@]} -eq 0 ]; then
  mapfile -t units < <(awk '!/^#/ && NF { print $1 }' syn/units.txt)
elif [ ${#units[@]} -eq 0 ]; then
  # Longest proofs first
  units=(lgn_chan_ctrl lgn_gain lgn_lock lgn_mode lgn_notch_pair lgn_record_fifo
         lgn_meas lgn_track_regs lgn_epoch_sum lgn_loop_engine
         lgn_dump_arb lgn_corr_bank lgn_estimator lgn_discrim lgn_input_cond
         lgn_dma_ring "lgn_regs_axil:HasAcq=1" lgn_code_ram lgn_sample_bus lgn_loop_starts
         lgn_track_sync lgn_acq_lanes lgn_acq_peak lgn_acq_regs lgn_acq_capture
         lgn_acq_power lgn_acq_search lgn_acq_replica)
  for bank in 1 2 3 4 5 6 7; do units+=("lgn_corr_bank:BankIndex=$bank"); done
  # Compact build: 24 channels in three banks, one band, no notch filters
  units+=("lgn_chan_ctrl:NumChannels=24" "lgn_tracking:NumChannels=24"
          "lgn_dump_arb:NumChannels=24,NumBanks=3" "lgn_meas:NumChannels=24,HasDma=0"
          "lgn_input_cond:HasNotch=0" "lgn_sample_bus:NumBands=1" "lgn_code_ram:NumBanks=3"
          "lgn_regs_apb:NumChannels=24,NumBands=1,HasDma=0,HasAiding=0,HasNotch=0,HasAcq=1")
fi
budget=${EQCHECK_BUDGET_S:-3600}
jobs=${EQCHECK_JOBS:-2}
threads=${EQCHECK_THREADS:-4}
here=$(pwd -P)

mkdir -p "$out"
out=$(cd "$out" && pwd -P)

# The RAM macros stay black boxes, compared at their pins
grep -v '/macros/' rtl/lgn_core.f > "$out/sources.f"

prove_unit() {
  local unit=${1%%:*}
  local dir=$out/${1//[:,]/.}
  local parameters=()
  [ "$unit" = "$1" ] || IFS=, read -r -a parameters <<< "${1#*:}"
  rm -rf "$dir"
  mkdir -p "$dir/in"
  cd "$here" || return 1

  local start=$SECONDS synth_s=0 netlist
  if [ -n "$routed" ]; then
    # The layout unit's top and parameters, and its netlist after routing
    local row
    row=$(awk -v name="$unit" '$1 == name' syn/units.txt)
    read -r _ unit row <<< "$row"
    read -r -a parameters <<< "${row:-}"
    netlist=$routed/$1/flow/results/asap7/lourdes/$1/6_final.v
    if [ -z "$unit" ] || [ ! -s "$netlist" ]; then
      echo "error no routed netlist" > "$dir/result"
      return 0
    fi
    cp "$netlist" "$dir/in/$unit.v"
    cp "$routed/$1/synth/libraries.txt" "$dir/in/libraries.txt"
    cp -r "$routed/$1/synth/stages" "$dir/in/stages"
  else
    SYNTH_THREADS=${SYNTH_THREADS:-8} TMPDIR=/tmp gatesyn tools/synth.tcl "$unit" "$out/sources.f" syn/constraints.sdc \
      "$dir/in" "$dir/in/stages" "${parameters[@]}" > "$dir/synth.log" 2>&1
    local synth_rc=$?
    if [ $synth_rc -ne 0 ] || [ ! -s "$dir/in/$unit.v" ]; then
      echo "error synthesis exit $synth_rc" > "$dir/result"
      return 0
    fi
    synth_s=$((SECONDS - start))
  fi
  local parameter_args=()
  for setting in "${parameters[@]}"; do parameter_args+=(-G "$setting"); done

  local libs=()
  mapfile -t libs < "$dir/in/libraries.txt"
  local lib_args=()
  for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done
  TMPDIR=/tmp gatesyn ref --top "$unit" "${lib_args[@]}" "${parameter_args[@]}" --ignore-assertions \
    --findings "$dir/in/findings.txt" -o "$dir/in/ref.v" -f "$out/sources.f" \
    > "$dir/ref.log" 2>&1
  local ref_rc=$?
  if [ $ref_rc -ne 0 ] || [ ! -s "$dir/in/ref.v" ]; then
    echo "error reference exit $ref_rc" > "$dir/result"
    return 0
  fi

  local lib_list
  lib_list=$(printf "'%s', " "${libs[@]}")
  cat > "$dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/$unit.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
budget_wall_s: $budget
threads: $threads
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

  # The checker refuses inputs in its working folder and paths through links
  start=$SECONDS
  (cd "$dir" && eqcheck --config job.yaml > eqcheck.out 2>&1)
  local eq_rc=$?
  local eq_s=$((SECONDS - start))
  local cells verdict
  if [ -n "$routed" ]; then
    cells=$(grep -c '^ *[A-Za-z0-9_]*_ASAP7_75t_R ' "$dir/in/$unit.v")
  else
    cells=$(sed -n 's/.*\[FLOW-040\] \([0-9]*\) cells.*/\1/p' "$dir/synth.log" | tail -n 1)
  fi
  case $eq_rc in
    0) verdict=proved ;;
    1|2) verdict="not proved" ;;
    *) verdict=error ;;
  esac
  echo "$verdict exit $eq_rc cells ${cells:-?} synthesis ${synth_s}s proof ${eq_s}s" > "$dir/result"
}

# Two units at a time, since synthesis takes many threads and memory
running=0
for unit in "${units[@]}"; do
  prove_unit "$unit" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

for unit in "${units[@]}"; do
  line=$(cat "$out/${unit//[:,]/.}/result" 2>/dev/null || echo "error no result")
  printf '%-28s %s\n' "$unit" "$line"
done | tee "$out/summary.txt"
proved=$(grep -c ' proved exit 0 ' "$out/summary.txt" || true)
total=${#units[@]}
echo "eqcheck: $proved of $total units proved equivalent"
[ "$proved" -eq "$total" ]
