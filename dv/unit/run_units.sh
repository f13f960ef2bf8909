#!/bin/bash
# Runs the unit benches side by side and fails if any of them fails.
set -u
build=${1:?usage: run_units.sh BUILD_DIR}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build"

# UNIT_TIER=ci runs each bench in its smallest configuration on the first
# seed of each random run, and no UNIT_TIER (make regress) every
# configuration and seed that the bench scripts list. The top-level tests run
# every unit at full size in CI.
units="otab side cold hot migr pub rescan"
configs_ci_otab="FORMAL"
configs_ci_side="formal"
configs_ci_cold="FORMAL"
configs_ci_hot="FORMAL"
configs_ci_migr="FORMAL PAIR"
configs_ci_pub="PNR"
seeds_ci_cold="1"
seeds_ci_hot="1 2"
seeds_ci_migr="1"
seeds_ci_pub="1"

# The benches compile without optimization, as the bench mutants do, so the
# mutant builds find every file that their line leaves alone in the compiler
# cache. Each bench's test code is inlined into coroutines of several MB,
# which took longer to compile at -Os than every bench run together.
export MAKEFLAGS="${MAKEFLAGS:-} OPT_FAST=-O0 OPT_GLOBAL=-O0"

# CPU seconds (user and system) of the children in the output of times
cpu_seconds() {
  sed -n 2p "$1" | awk '{ split($1, u, /[ms]/); split($2, s, /[ms]/); printf "%.0f", u[1] * 60 + u[2] + s[1] * 60 + s[2] }'
}

for unit in $units; do
  seeds=""
  configs=""
  if [ "${UNIT_TIER:-}" = ci ]; then
    eval "seeds=\${seeds_ci_$unit:-}"
    eval "configs=\${configs_ci_$unit:-}"
  fi
  (
    if [ -n "$configs" ]; then export UNIT_CONFIGS="$configs"; fi
    start=$(date +%s)
    # shellcheck disable=SC2086
    "$here/$unit/run.sh" "$build/$unit" $seeds >"$build/$unit.txt" 2>&1
    rc=$?
    times >"$build/$unit.times"
    echo "$rc $(( $(date +%s) - start )) $(cpu_seconds "$build/$unit.times")" >"$build/$unit.rc"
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
