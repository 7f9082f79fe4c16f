#!/usr/bin/env bash
# Proves one mutant row equivalent to the original RTL with eqy.
# Usage: prove_equiv.sh ID [WORK_DIR]   (run from the repository root)
# Exit 0 only when eqy proves the module of the original file (gold) and the
# module of the mutated copy (gate) equivalent; any other outcome exits 1.
set -u
id=${1:?usage: prove_equiv.sh ID [WORK_DIR]}
work=${2:-build/mutants/equiv/$id}
table=dv/mutants/mutants.tsv

[ -f "$table" ] || { echo "$id: missing $table"; exit 1; }
command -v eqy > /dev/null || { echo "$id: eqy not found"; exit 1; }
command -v yosys > /dev/null || { echo "$id: yosys not found"; exit 1; }
command -v yosys-abc > /dev/null || { echo "$id: yosys-abc not found"; exit 1; }

row=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' "$table")
[ -n "$row" ] || { echo "$id: no such row"; exit 1; }
IFS=$'\t' read -r _ _ file line _ _ old new test <<< "$row"
[ -f "$file" ] || { echo "$id: missing $file"; exit 1; }

# Module under proof: the eqy:<module> test column, else the file's own module
module=${test#eqy:}
if [ "$module" = "$test" ]; then
  module=$(sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z_0-9]\+\).*/\1/p' "$file" | head -1)
fi
[ -n "$module" ] || { echo "$id: no module found in $file"; exit 1; }

# The row's line, found again by its text if it moved (see apply_mutant.py)
found=$(dv/mutants/apply_mutant.py "$file" "$line" "$old" "$new") || { echo "$id: $found in $file"; exit 1; }
line=${found%% *}
# A line in a reset branch takes the proof from reset below. The partition
# proofs of eqy do not see asynchronous reset values, and on the code RAM row
# M19 they prove a real reset-value fault equivalent.
in_reset=$(LINE="$line" python3 -c '
import os, sys
lines = open(sys.argv[1]).read().split("\n")
n = int(os.environ["LINE"]) - 1
indent = len(lines[n]) - len(lines[n].lstrip())
for text in reversed(lines[:n]):
    if text.strip() and len(text) - len(text.lstrip()) < indent:
        print("yes" if "rst_n" in text else "no")
        break
' "$file")
[ "$in_reset" = yes ] || [ "$in_reset" = no ] || { echo "$id: no enclosing block for line $line of $file"; exit 1; }

root=$(pwd)
rm -rf "$work"
mkdir -p "$work/gate"
work=$(cd "$work" && pwd)
gate_file=$work/gate/$(basename "$file")
dv/mutants/apply_mutant.py "$file" "$line" "$old" "$new" "$gate_file" > /dev/null
cmp -s "$file" "$gate_file" && { echo "$id: mutation left $file unchanged"; exit 1; }

# Packages first (lgn_pkg ahead of the unit packages), the file under proof
# next; other modules are found by name in rtl/.
packages="$root/rtl/lgn_pkg.sv"
for p in "$root"/rtl/lgn_*_pkg.sv; do packages="$packages $p"; done
# Memory macros stay black boxes: gold and gate share them, so their outputs
# are matched as free inputs.
slang_args="-D SYNTHESIS -I $root/rtl -y $root/rtl -y $root/rtl/macros -Y .sv"
for m in "$root"/rtl/macros/*.sv; do
  [ -f "$m" ] && slang_args="$slang_args --blackboxed-module $(basename "$m" .sv)"
done
gold_sources=""
gate_sources=""
for p in $packages; do
  if [ "$p" = "$root/$file" ]; then
    gold_sources="$gold_sources $p"
    gate_sources="$gate_sources $gate_file"
  else
    gold_sources="$gold_sources $p"
    gate_sources="$gate_sources $p"
  fi
done
case " $packages " in
  *" $root/$file "*) ;;
  *)
    gold_sources="$gold_sources $root/$file"
    gate_sources="$gate_sources $gate_file"
    ;;
esac

# Proof of a reset-value row. Gold and gate go into one miter with shared
# inputs, and its reset is held low in the first cycle, so each copy starts
# from its own reset state. The RAM wrapper is cut out of both: its read data
# becomes one free input of both copies, and its address, controls and write
# data are compared like outputs. Multipliers are cut out the same way, the
# $mul cells and the product registers of the notch filter (prod_q), whose
# products are written out as gates. Registers without a reset start at zero in
# both copies, and undefined values are tied to zero. ABC's dprove then shows
# the miter output zero in every reachable state, by register correspondence
# (k-induction) and interpolation, so the proof is not bounded in depth.
prove_from_reset() {
  local read_gold="read_slang $slang_args --blackboxed-module lgn_ram_sp $gold_sources --top $module"
  local read_gate="read_slang $slang_args --blackboxed-module lgn_ram_sp $gate_sources --top $module"
  local copy_steps="hierarchy -top $module
proc
flatten
memory_map
expose -evert t:lgn_ram_sp
opt_clean
autoname t:\$mul %co:+[Y]
submod -name multipliers t:\$mul
expose -evert t:multipliers
expose -cut w:prod_q*
setundef -zero"
  cat > "$work/miter.ys" << EOF
$read_gold
$copy_steps
rename $module gold
design -stash gold
$read_gate
$copy_steps
rename $module gate
design -copy-from gold -as gold gold
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
write_rtlil miter.il
write_json miter.json
EOF
  if ! (cd "$work" && timeout 600 yosys -q -l miter.log miter.ys > /dev/null 2>&1); then
    echo "$id NOT PROVED $module (no miter, log $work/miter.log)"
    return 1
  fi
  if ! dv/mutants/proof_top.py "$work/miter.json" > "$work/proof_top.v" 2> "$work/proof_top.log"; then
    echo "$id NOT PROVED $module (no proof top, log $work/proof_top.log)"
    return 1
  fi

  cat > "$work/aiger.ys" << EOF
read_rtlil miter.il
read_verilog -formal proof_top.v
prep -top proof_top
flatten
async2sync
techmap
setundef -zero
setundef -zero -init
opt -fast
dffunmap
techmap
aigmap
opt_clean
write_aiger -zinit proof.aig
EOF
  if ! (cd "$work" && timeout 600 yosys -q -l aiger.log aiger.ys > /dev/null 2>&1) || [ ! -s "$work/proof.aig" ]; then
    echo "$id NOT PROVED $module (no AIGER model, log $work/aiger.log)"
    return 1
  fi

  (cd "$work" && timeout 1800 yosys-abc -c "read_aiger proof.aig; fold; strash; dprove -v" > dprove.log 2>&1)
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^Networks are equivalent" "$work/dprove.log"; then
    echo "$id EQUIVALENT $module (from reset)"
    return 0
  fi
  echo "$id NOT PROVED $module (from reset, abc exit $rc, log $work/dprove.log)"
  return 1
}

# A change that leaves the elaborated module as it was, such as a generate
# condition that holds either way at the module's parameters, is settled by
# comparing the two netlists after elaboration, without their source
# locations. Any difference falls through to the proofs below.
same_netlist() {
  local side sources
  for side in gold gate; do
    sources=$gold_sources
    [ "$side" = gate ] && sources=$gate_sources
    cat > "$work/$side-netlist.ys" << EOF
read_slang $slang_args $sources --top $module
hierarchy -top $module
proc
opt_clean
write_rtlil $side.il
EOF
    (cd "$work" && timeout 900 yosys -q -l "$side-netlist.log" "$side-netlist.ys" > /dev/null 2>&1) || return 1
    grep -v 'attribute .src' "$work/$side.il" > "$work/$side-plain.il" || return 1
  done
  cmp -s "$work/gold-plain.il" "$work/gate-plain.il"
}

if same_netlist; then
  echo "$id EQUIVALENT $module (same netlist after elaboration)"
  exit 0
fi

if [ "$in_reset" = yes ]; then
  prove_from_reset
  exit
fi

# Undefined values and flip-flop initial values are tied to zero in both
# designs. Left free, the PDR engine picks them apart in gold and gate and
# reports a difference the mutant did not make.
cat > "$work/$id.eqy" << EOF
[gold]
read_slang $slang_args $gold_sources --top $module
prep -top $module
memory_map
setundef -undriven -zero -init
opt_clean

[gate]
read_slang $slang_args $gate_sources --top $module
prep -top $module
memory_map
setundef -undriven -zero -init
opt_clean

[strategy sat]
use sat
depth 10
timeout 20

[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 900
EOF

# Partitions that hold a multiplier time out in SAT, and abc settles them by
# structural hashing, so they fall through to the second strategy.
(cd "$work" && timeout 1800 eqy -f -j "${EQY_JOBS:-8}" "$id.eqy" > eqy.log 2>&1)
rc=$?
if [ $rc -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "$id EQUIVALENT $module"
  exit 0
fi
echo "$id NOT PROVED $module (eqy exit $rc, log $work/eqy.log)"
exit 1
