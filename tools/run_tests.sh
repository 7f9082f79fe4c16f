#!/usr/bin/env bash
# Runs the test lists in Poppy or Verilator and prints one summary line.
# Usage: run_tests.sh poppy|verilator BUILD_DIR JOBS LIST...
# A list line is: NAME TB_FILELIST TB_TOP [+PLUSARG ...]; '#' starts a comment.
# @RUN@ in a plusarg stands for the test's own run folder.
# A test passes when the simulator exits 0 and the log holds
# "TEST PASSED checks=N" with N > 0. Tests named ``test:NAME`` in
# doc/known_issues.rst are reported but do not fail the run; ``test:SIM/NAME``
# (SIM sim for Poppy, or verilator) excuses the run in that simulator only.
# Rows run longest first, by the times of dv/tests/times.txt (make test-times),
# and rows without a time right behind those of LONG_ROW_SECONDS or more.
# Verilator models are built with line, branch and user coverage, and every
# row writes its own coverage.dat, which make coverage merges.
set -u
sim=$1; build=$2; jobs=$3; shift 3
mkdir -p "$build"
# Name of the simulator in the known issues and the times file
case $sim in poppy) label=sim ;; *) label=$sim ;; esac
known=$(grep -o 'test:[A-Za-z0-9_/]*' doc/known_issues.rst 2>/dev/null | sed 's/test://' | sort -u)
only=${TESTS:-}

rows=$build/rows.txt
: > "$rows"
rm -f "$build"/vl_*.done
for list in "$@"; do
  [ -f "$list" ] || { echo "missing test list $list"; exit 1; }
  grep -v '^\s*#' "$list" | grep -v '^\s*$' >> "$rows"
done
if [ -n "$only" ]; then
  grep -E "^($(echo "$only" | tr ' ,' '||'))\s" "$rows" > "$rows.f" || true
  mv "$rows.f" "$rows"
fi
[ -s "$rows" ] || { echo "no tests selected"; exit 1; }

# Rows of LONG_ROW_SECONDS or more, and rows without a time, run at the normal
# priority, the Verilator model builds at nice 5 and the other rows at nice 10.
# In make ci the three runners start far more jobs than there are cores, and
# the long rows, which set the wall time, then keep a whole core while the
# short ones share the rest.
long_row=${LONG_ROW_SECONDS:-300}

# Longest first, and rows of equal time keep their list order. A row without
# a time may be a long one, so it goes right behind the long rows rather than
# ahead of them, where a batch of new rows would hold back the longest run of
# the step. The rows with their times in front go to rows_timed.txt for the
# priority below, and rows.txt, which the coverage step reads, keeps the rows
# alone.
times_file=dv/tests/times.txt
[ -f "$times_file" ] || times_file=/dev/null
timed=$build/rows_timed.txt
awk -v label="$label" -v long_row="$long_row" 'NR == FNR { if ($1 == label) seconds[$2] = $3; next }
  { if ($1 in seconds) print seconds[$1], seconds[$1], $0; else print long_row - 0.5, "new", $0 }' \
  "$times_file" "$rows" | sort -s -k1,1gr | cut -d' ' -f2- > "$timed"
cut -d' ' -f2- "$timed" > "$rows"

# Verilator model of one testbench, built once per run, with coverage. Long functions of
# the model are split and spread over many C++ files, which compile in parallel on JOBS
# cores. The C++ compiler options are Verilator's defaults for every model. The harness
# ends a run on $stop, $fatal or the error limit as on $finish, so that the coverage
# database is written, and exits with 1 after any error.
build_model() {
  local build=$1 flist=$2 top=$3
  local key; key=$(echo "$flist-$top" | tr '/.' '__')
  ( flock 9
    if [ ! -f "$build/vl_$key.done" ]; then
      local start=$SECONDS
      rm -f "$build/vl_$key/V$top"
      nice -n 5 verilator --cc --exe --build --timing --assert -j "$VL_JOBS" -Wno-fatal -Wno-lint -Wno-style \
        --coverage-line --coverage-user --output-split 20000 --output-split-cfuncs 5000 \
        "$PWD/dv/common/lgn_vl_main.cpp" -CFLAGS "-DLGN_VL_TOP=V$top" \
        -f "$flist" --top-module "$top" -Mdir "$build/vl_$key" > "$build/vl_$key.log" 2>&1
      echo "$((SECONDS - start))" > "$build/vl_$key.done"
    fi ) 9> "$build/vl_$key.lock"
}
export -f build_model
export VL_JOBS=$jobs
# With ccache, Verilator's own runtime compiles once for all the models of a run
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$(cd "$build" && pwd)/ccache}
fi

run_one() {
  local niceness=$1 sim=$2 build=$3 name=$4 flist=$5 top=$6; shift 6
  local dir=$build/$name log=$build/$name/run.log start=$SECONDS
  mkdir -p "$dir"
  set -- "${@//@RUN@/$dir}"
  # A row may raise its own wall-clock limit with +TIME_LIMIT=SECONDS
  local limit=1800 arg args=()
  for arg in "$@"; do
    case $arg in
      +TIME_LIMIT=*) limit=${arg#+TIME_LIMIT=} ;;
      *) args+=("$arg") ;;
    esac
  done
  set -- "${args[@]}"
  local rc
  if [ "$sim" = poppy ]; then
    timeout "$limit" nice -n "$niceness" poppy sim -f "$flist" --top "$top" --seed 1 \
      --stop-after-errors 20 "$@" > "$log" 2>&1
    rc=$?
  else
    local key; key=$(echo "$flist-$top" | tr '/.' '__')
    local bin=$build/vl_$key/V$top
    build_model "$build" "$flist" "$top"
    start=$SECONDS
    if [ -x "$bin" ]; then
      set -- "$@" "+verilator+coverage+file+$dir/coverage.dat"
      rm -f "$dir/coverage.dat"
      timeout "$limit" nice -n "$niceness" "$bin" +verilator+seed+1 "$@" > "$log" 2>&1
      rc=$?
    else
      cp "$build/vl_$key.log" "$log"; rc=99
    fi
  fi
  local checks
  checks=$(grep -o 'TEST PASSED checks=[0-9]*' "$log" | tail -1 | sed 's/.*=//')
  if [ "$rc" -eq 0 ] && [ -n "$checks" ] && [ "$checks" -gt 0 ] && ! grep -q 'TEST FAILED' "$log"; then
    echo "PASS $name ($checks checks, $((SECONDS - start)) s)"
  else
    echo "FAIL $name (exit $rc, log $log, $((SECONDS - start)) s)"
  fi
}
export -f run_one

# Verilator models build in the order of their first test, beside the tests.
# A test waits on the lock of its model only, so the tests of a model start
# as soon as it is built rather than after the last build.
builder=
if [ "$sim" = verilator ]; then
  awk '!seen[$2 " " $3]++ { print $2; print $3 }' "$rows" | \
    xargs -P "$jobs" -n 2 bash -c 'build_model "$0" "$1" "$2"' "$build" &
  builder=$!
fi

results=$build/results.txt
while read -r seconds name flist top args; do
  niceness=10
  if [ "$seconds" = new ] || awk -v s="$seconds" -v l="$long_row" 'BEGIN { exit !(s >= l) }'; then
    niceness=0
  fi
  echo "$niceness $sim $build $name $flist $top${args:+ $args}"
done < "$timed" | xargs -P "$jobs" -d '\n' -n 1 bash -c 'run_one $0' > "$results"
[ -z "$builder" ] || wait "$builder"

sort "$results"
sed -n "s/^[A-Z]* \([^ ]*\) (.* \([0-9]*\) s)\$/$label \1 \2/p" "$results" | sort > "$build/times.txt"
pass=0; fail=0; known_fail=0
while read -r verdict name rest; do
  if [ "$verdict" = PASS ]; then pass=$((pass+1));
  elif echo "$known" | grep -qx -e "$name" -e "$label/$name"; then known_fail=$((known_fail+1));
  else fail=$((fail+1)); fi
done < "$results"
echo "$sim: known issues failing: $known_fail"
echo "$sim: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
