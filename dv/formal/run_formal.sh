#!/usr/bin/env bash
# Runs every SymbiYosys task under dv/formal, JOBS at a time (default 2), and
# fails unless every task passes.
# Usage: run_formal.sh BUILD_DIR
set -u
build=$1
jobs=${JOBS:-2}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
# abc can hang where TMPDIR is long
export TMPDIR=/tmp

run_task() {
  local build=$1 job=$2 task=$3
  local name dir log start rc seconds kind status depth
  name=$(basename "$job" .sby)
  dir=$build/${name}_$task
  log=$build/${name}_$task.log
  rm -rf "$dir"
  start=$(date +%s)
  if [ "$task" = default ]; then
    (cd "$(dirname "$job")" && sby -f "$(basename "$job")" -d "$dir") > "$log" 2>&1
  else
    (cd "$(dirname "$job")" && sby -f "$(basename "$job")" -d "$dir" "$task") > "$log" 2>&1
  fi
  rc=$?
  seconds=$(( $(date +%s) - start ))
  # A pass needs exit 0 and the PASS line, so an error or time-out never passes
  if [ $rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$log"; then
    # The induction length is the task's depth option, 20 when not set
    depth=$(sed -n "s/^\($task: \)\{0,1\}depth \([0-9]*\)$/\2/p" "$job" | tail -1)
    if grep -q 'successful proof by k-induction' "$log"; then
      kind="unbounded by k-induction of depth ${depth:-20}"
    elif grep -q 'engine_0 (abc pdr) returned PASS' "$log"; then
      kind="unbounded by PDR"
    else
      echo "FAIL $name $task (passed, but not by k-induction or PDR, log $log)"
      return
    fi
    echo "PASS $name $task (${seconds} s, $kind)"
  else
    status=$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' "$log" | tail -1)
    echo "FAIL $name $task (${status:-no result}, exit $rc, log $log)"
  fi
}
export -f run_task

# Jobs whose proofs do not close yet stay out of the run, each named with its
# reason in open.txt and printed, so that the log says what was not proved
open_list=$here/open.txt
# The slowest jobs go first, so that they do not start last on a busy machine
first="dump_arb regs lock_gen loop_gen record_fifo"
jobs_in_order() {
  local name
  for name in $first; do ls "$here"/$name/*.sby; done
  for job in "$here"/*/*.sby; do
    name=$(basename "$(dirname "$job")")
    case " $first " in *" $name "*) ;; *) echo "$job" ;; esac
  done
}

for job in $(jobs_in_order); do
  name=$(basename "$job" .sby)
  if [ -f "$open_list" ] && grep -q "^$name " "$open_list"; then
    echo "formal: $name left out: $(grep "^$name " "$open_list" | cut -d' ' -f2-)" >&2
    continue
  fi
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$job" | grep -v '^\[' | grep -v '^\s*$' | awk '{print $1}')
  for task in ${tasks:-default}; do
    printf '%s\0%s\0' "$job" "$task"
  done
done | xargs -0 -n 2 -P "$jobs" bash -c 'run_task "$0" "$@"' "$build" > "$build/results.txt"

sort -k2 "$build/results.txt"
passed=$(grep -c '^PASS ' "$build/results.txt")
failed=$(grep -vc '^PASS ' "$build/results.txt")
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
