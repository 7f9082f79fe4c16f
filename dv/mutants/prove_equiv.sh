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
# Refuse a line in a reset branch. The partition proofs below do not see
# asynchronous reset values, and on the code RAM row M19 they prove a real
# reset-value fault equivalent.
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
[ "$in_reset" = "no" ] || { echo "$id: line $line of $file is a reset value, which eqy cannot judge here"; exit 1; }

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
