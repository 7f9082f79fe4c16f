#!/usr/bin/env bash
# Runs every SymbiYosys job under dv/formal and fails unless every task passes.
# Usage: run_formal.sh BUILD_DIR
set -u
build=$1
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }

failed=0
passed=0
for job in "$here"/*/*.sby; do
  name=$(basename "$job" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$job" | grep -v '^\[' | grep -v '^\s*$' | awk '{print $1}')
  [ -n "$tasks" ] || tasks=default
  for task in $tasks; do
    dir=$build/${name}_$task
    rm -rf "$dir"
    start=$(date +%s)
    if [ "$task" = default ]; then
      (cd "$(dirname "$job")" && sby -f "$(basename "$job")" -d "$dir") > "$build/${name}_$task.log" 2>&1
    else
      (cd "$(dirname "$job")" && sby -f "$(basename "$job")" -d "$dir" "$task") > "$build/${name}_$task.log" 2>&1
    fi
    rc=$?
    seconds=$(( $(date +%s) - start ))
    # A pass needs exit 0 and the PASS line, so an error or time-out never passes
    if [ $rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$build/${name}_$task.log"; then
      if grep -q 'successful proof by k-induction' "$build/${name}_$task.log"; then
        kind="k-induction"
      else
        kind="PDR"
      fi
      echo "PASS $name $task (${seconds} s, unbounded by $kind)"
      passed=$((passed + 1))
    else
      status=$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' "$build/${name}_$task.log" | tail -1)
      echo "FAIL $name $task (${status:-no result}, exit $rc, log $build/${name}_$task.log)"
      failed=$((failed + 1))
    fi
  done
done
echo "formal: $passed passed, $failed failed"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
