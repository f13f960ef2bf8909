#!/bin/sh
# Runs the unit benches side by side and fails if any of them fails.
set -u
build=${1:?usage: run_units.sh BUILD_DIR}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build"

for unit in otab side cold hot migr pub rescan; do
  "$here/$unit/run.sh" "$build/$unit" >"$build/$unit.txt" 2>&1 &
  eval "pid_$unit=$!"
done

status=0
for unit in otab side cold hot migr pub rescan; do
  eval "pid=\$pid_$unit"
  if wait "$pid"; then
    echo "UNIT $unit PASS"
  else
    echo "UNIT $unit FAIL"
    tail -20 "$build/$unit.txt"
    status=1
  fi
  grep -E "PASS|FAIL" "$build/$unit.txt" | sed "s/^/  $unit: /"
done
exit $status
