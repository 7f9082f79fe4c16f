#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the tree and runs its test in
# Poppy. Every row's unit must be listed in ci_units.txt, and a row of a unit
# that is not is reported open. Killed: the test ran and failed (a check, an
# assertion or the cycle watchdog). A mutant that does not build, a wall-clock
# time-out or a pass is not a kill.
# Rows whose test is eqy:<module> are proved by dv/mutants/prove_equiv.sh, which
# takes too long for CI: the default mode only checks that their line is still
# there and lists them as not run, and the mode "equiv" runs their proofs.
# A WAIVED row is checked the same way and counts as waived (at most two).
# Every test of the table first runs once on the unmutated tree, and a row
# whose test does not pass there is open (BASEFAIL), because its failure on the
# copy would say nothing about the mutant.
# Usage: run_mutants.sh BUILD_DIR JOBS [tests|equiv]
set -u
build=$1; jobs=$2; mode=${3:-tests}
table=dv/mutants/mutants.tsv
units=dv/mutants/ci_units.txt
max_waived=2
[ -f "$table" ] || { echo "missing $table"; exit 1; }
[ -f "$units" ] || { echo "missing $units"; exit 1; }
case $mode in tests | equiv) ;; *) echo "unknown mode $mode"; exit 1 ;; esac
rm -rf "$build"; mkdir -p "$build"

run_row() {
  local build=$1 mode=$2 id=$3 file=$4 line=$5 old=$6 new=$7 test=$8
  local dir=$build/$id found how
  # The row's line, found again by its text if it moved (see apply_mutant.py)
  found=$(dv/mutants/apply_mutant.py "$file" "$line" "$old" "$new") || { echo "$id $found"; return; }
  line=${found%% *}
  how=${found#"$line"}
  if [[ $test == eqy:* ]]; then
    if [ "$mode" = tests ]; then
      echo "$id EQY $test not run here, proved by make mutants-equiv"
    elif dv/mutants/prove_equiv.sh "$id" "$dir" > "$build/$id.txt" 2>&1; then
      echo "$id EQUIVALENT $test"
    else
      echo "$id NOTPROVED $test, see $build/$id.txt"
    fi
    return
  fi
  if [ "$test" = WAIVED ]; then echo "$id WAIVED"; return; fi
  local lists
  lists=$(grep -l "^$test[[:space:]]" dv/tests/*.list | head -1)
  [ -n "$lists" ] || { echo "$id NOTEST $test"; return; }
  grep -q "^PASS $test " "$build/base/results.txt" || { echo "$id BASEFAIL $test fails on the unmutated design"; return; }
  mkdir -p "$dir"
  cp -r rtl dv tools "$dir/"
  mkdir -p "$dir/doc" "$dir/build"; cp doc/known_issues.rst "$dir/doc/" 2>/dev/null || true
  dv/mutants/apply_mutant.py "$file" "$line" "$old" "$new" "$dir/$file" > /dev/null
  ( cd "$dir" && TESTS="$test" tools/run_tests.sh poppy run 1 "$lists" > result.txt 2>&1 )
  local log=$dir/run/$test/run.log
  # Poppy prints "Time:" under every run-time error, a build error has none
  if grep -q "^PASS $test" "$dir/result.txt"; then
    echo "$id SURVIVED $test (line $line$how)"
  elif grep -q "(exit 124," "$dir/result.txt"; then
    echo "$id TIMEOUT $test (line $line$how)"
  elif [ -f "$log" ] && grep -qE "TEST FAILED|Time:|watchdog|assert" "$log"; then
    echo "$id KILLED $test (line $line$how)"
  else
    echo "$id NOBUILD $test (line $line$how)"
  fi
}
export -f run_row

awk -F'\t' -v mode="$mode" 'NR==FNR { ci[$1] = 1; next }
  /^#/ || NF < 9 { next }
  ($2 in ci) && (mode == "tests" || $9 ~ /^eqy:/) { print }' "$units" "$table" > "$build/rows.tsv"
[ -s "$build/rows.tsv" ] || { echo "no mutant rows of mode $mode for the units in CI"; exit 1; }

# The tests of the test rows on the unmutated tree
if [ "$mode" = tests ]; then
  base_tests=$(awk -F'\t' '$9 !~ /^eqy:/ && $9 != "WAIVED" { print $9 }' "$build/rows.tsv" | sort -u | paste -sd' ')
  mkdir -p "$build/base"
  : > "$build/base/results.txt"
  if [ -n "$base_tests" ]; then
    TESTS="$base_tests" tools/run_tests.sh poppy "$build/base" "$jobs" dv/tests/*.list > "$build/base.txt" 2>&1
    grep -q '^poppy: [0-9]* passed' "$build/base.txt" || { echo "the unmutated run did not finish, see $build/base.txt"; exit 1; }
  fi
fi

while IFS=$'\t' read -r id unit file line kind op old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done < "$build/rows.tsv" | xargs -0 -n 6 -P "$jobs" bash -c 'run_row "$0" "$@"' "$build" "$mode" > "$build/results.txt"

# A row of a unit left out of ci_units.txt is open, never skipped
awk -F'\t' -v mode="$mode" -v units="$units" 'NR==FNR { ci[$1] = 1; next }
  /^#/ || NF < 9 { next }
  !($2 in ci) && (mode == "tests" || $9 ~ /^eqy:/) { print $1 " UNLISTED unit " $2 " is not in " units }' \
  "$units" "$table" >> "$build/results.txt"

sort "$build/results.txt"
count() { grep -c "$1" "$build/results.txt" || true; }
if [ "$mode" = equiv ]; then
  proved=$(count ' EQUIVALENT ')
  other=$(grep -vc ' EQUIVALENT ' "$build/results.txt" || true)
  echo "mutants-equiv: $proved proved equivalent, $other not proved"
  [ "$other" -eq 0 ]
  exit
fi
killed=$(count ' KILLED ')
equiv=$(count ' EQY ')
waived=$(count ' WAIVED$')
other=$(grep -vc ' KILLED \| EQY \| WAIVED$' "$build/results.txt" || true)
echo "mutants: $killed killed, $((equiv + waived + other)) not killed ($equiv eqy rows not run here, proved by make mutants-equiv; $waived waived; $other open)"
[ "$other" -eq 0 ] && [ "$waived" -le "$max_waived" ]
