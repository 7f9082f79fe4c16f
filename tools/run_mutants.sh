#!/usr/bin/env bash
# Applies each mutant of the table whose unit runs in CI to a copy of the tree
# and runs its test in Poppy. Killed: the test ran and failed (a check, an
# assertion or the cycle watchdog). A mutant that does not build, a wall-clock
# time-out or a pass is not a kill. A row whose test is eqy:<module> is handed
# to dv/mutants/prove_equiv.sh instead and counts only when eqy proves it
# equivalent. Usage: run_mutants.sh BUILD_DIR JOBS
set -u
build=$1; jobs=$2
table=dv/mutants/mutants.tsv
units=dv/mutants/ci_units.txt
[ -f "$table" ] || { echo "missing $table"; exit 1; }
[ -f "$units" ] || { echo "missing $units"; exit 1; }
rm -rf "$build"; mkdir -p "$build"

run_row() {
  local build=$1 id=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir=$build/$id
  mkdir -p "$dir"
  cp -r rtl dv tools "$dir/"
  mkdir -p "$dir/doc" "$dir/build"; cp doc/known_issues.rst "$dir/doc/" 2>/dev/null || true
  # A line that moved is found again by its text, if it is still there exactly once
  local current matches
  current=$(sed -n "${line}p" "$dir/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    matches=$(OLD="$old" python3 -c '
import os, sys
old = os.environ["OLD"]
hits = [n + 1 for n, text in enumerate(open(sys.argv[1]).read().split("\n")) if text.strip() == old]
print(hits[0] if len(hits) == 1 else "")
' "$dir/$file")
    if [ -z "$matches" ]; then echo "$id GONE line changed"; return; fi
    line=$matches
  fi
  if [[ $test == eqy:* ]]; then
    if dv/mutants/prove_equiv.sh "$id" "$dir/equiv" > "$dir/result.txt" 2>&1; then
      echo "$id EQUIVALENT $test"
    else
      echo "$id NOTPROVED $test"
    fi
    return
  fi
  NEW="$new" LINE="$line" python3 -c '
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
n = int(os.environ["LINE"]) - 1
indent = lines[n][: len(lines[n]) - len(lines[n].lstrip())]
lines[n] = indent + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
' "$dir/$file"
  local lists
  lists=$(grep -l "^$test[[:space:]]" dv/tests/*.list | head -1)
  [ -n "$lists" ] || { echo "$id NOTEST $test"; return; }
  ( cd "$dir" && TESTS="$test" tools/run_tests.sh poppy run 1 "$lists" > result.txt 2>&1 )
  local log=$dir/run/$test/run.log
  if grep -q "^PASS $test" "$dir/result.txt"; then
    echo "$id SURVIVED $test"
  elif [ -f "$log" ] && grep -qE "TEST FAILED|Time:|watchdog|assert" "$log"; then
    echo "$id KILLED $test"
  else
    echo "$id NOBUILD $test"
  fi
}
export -f run_row

awk -F'\t' 'NR==FNR { ci[$1] = 1; next } /^#/ || NF < 9 { next } ($2 in ci) { print }' \
  "$units" "$table" > "$build/rows.tsv"
[ -s "$build/rows.tsv" ] || { echo "no mutant rows for the units in CI"; exit 1; }

while IFS=$'\t' read -r id unit file line kind op old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done < "$build/rows.tsv" | xargs -0 -n 6 -P "$jobs" bash -c 'run_row "$0" "$@"' "$build" > "$build/results.txt"

sort "$build/results.txt"
killed=$(grep -c ' KILLED ' "$build/results.txt" || true)
equivalent=$(grep -c ' EQUIVALENT ' "$build/results.txt" || true)
other=$(grep -vc ' KILLED \| EQUIVALENT ' "$build/results.txt" || true)
waived=$(grep -c 'WAIVED' "$build/rows.tsv" || true)
echo "mutants: $killed killed, $other not killed ($equivalent proved equivalent, $waived waived in the table)"
[ "$other" -le "$waived" ]
