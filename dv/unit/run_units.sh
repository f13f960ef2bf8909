#!/bin/bash
# Runs the unit benches side by side and fails if any of them fails.
set -u
build=${1:?usage: run_units.sh BUILD_DIR}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build"

# UNIT_TIER=ci runs the first seed of each random run, and no UNIT_TIER (make
# regress) every seed that the bench scripts list.
units="otab side cold hot migr pub rescan"
seeds_ci_cold="1"
seeds_ci_hot="1 2"
seeds_ci_migr="1"
seeds_ci_pub="1"

# CPU seconds (user and system) of the children of this shell so far
child_cpu() {
  times | sed -n 2p | awk '{ split($1, u, /[ms]/); split($2, s, /[ms]/); printf "%.0f", u[1] * 60 + u[2] + s[1] * 60 + s[2] }'
}

for unit in $units; do
  seeds=""
  if [ "${UNIT_TIER:-}" = ci ]; then eval "seeds=\${seeds_ci_$unit:-}"; fi
  (
    start=$(date +%s)
    # shellcheck disable=SC2086
    "$here/$unit/run.sh" "$build/$unit" $seeds >"$build/$unit.txt" 2>&1
    rc=$?
    echo "$rc $(( $(date +%s) - start )) $(child_cpu)" >"$build/$unit.rc"
    exit $rc
  ) &
  eval "pid_$unit=$!"
done

status=0
for unit in $units; do
  eval "pid=\$pid_$unit"
  wait "$pid"
  rc=255; secs=0; cpu=0
  [ -f "$build/$unit.rc" ] && read -r rc secs cpu <"$build/$unit.rc"
  if [ "$rc" -eq 0 ]; then
    echo "UNIT $unit PASS (${secs}s, ${cpu}s cpu)"
  else
    echo "UNIT $unit FAIL (${secs}s, ${cpu}s cpu)"
    tail -20 "$build/$unit.txt"
    status=1
  fi
  grep -E "PASS|FAIL" "$build/$unit.txt" | sed "s/^/  $unit: /"
done
exit $status
