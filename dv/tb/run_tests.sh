#!/usr/bin/env bash
set -u
root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${1:?usage: run_tests.sh <build-dir> [extra.f|none] [test ...]}"
extra="${2:-}"
shift $(( $# >= 2 ? 2 : $# ))
only=("$@")
mkdir -p "$build"
build="$(cd "$build" && pwd)"
cd "$root"

if [ -z "$extra" ] && [ -f dv/checkers/checkers.f ]; then extra=dv/checkers/checkers.f; fi
extra_args=()
if [ -n "$extra" ] && [ "$extra" != none ]; then extra_args=(-f "$extra"); fi

jobs="$(nproc)"
limit="${TEST_TIMEOUT:-3600}"
echo "BUILD verilator into $build ${extra_args[*]}"
if ! verilator --binary --timing --assert -Wno-fatal --top-module tb_top --timescale 1ns/1ps \
    --x-assign unique --x-initial unique -O2 -j "$jobs" -Mdir "$build/obj" -o Vtb_top \
    -f rtl/ob.f "${extra_args[@]}" -f dv/tb/tb.f >"$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "SUMMARY build failed"
  exit 1
fi

# SELECTION, in file order
names=(); seeds=(); plus=(); knowns=()
while read -r name seed plusargs known _; do
  [ -z "${name:-}" ] && continue
  case "$name" in \#*) continue ;; esac
  if [ "${#only[@]}" -gt 0 ]; then
    hit=0; for t in "${only[@]}"; do [ "$t" = "$name" ] && hit=1; done
    [ "$hit" = 1 ] || continue
  fi
  names+=("$name"); seeds+=("$seed"); plus+=("$plusargs"); knowns+=("$known")
done <dv/tb/tests.txt

# One simulation per core; each leaves its exit status and run time beside its log
run_one() {
  local k="$1" args=() extra_plus=() log start rc
  if [ "${plus[$k]}" != "-" ]; then IFS=',' read -r -a args <<<"${plus[$k]}"; fi
  # TEST_PLUSARGS go ahead of the list's own, because the first match of a plusarg wins
  if [ -n "${TEST_PLUSARGS:-}" ]; then IFS=',' read -r -a extra_plus <<<"$TEST_PLUSARGS"; fi
  log="$build/${names[$k]}.${seeds[$k]}.log"
  start=$(date +%s)
  timeout "$limit" "$build/obj/Vtb_top" +TEST="${names[$k]}" +SEED="${seeds[$k]}" \
    +verilator+rand+reset+2 +verilator+seed+"${seeds[$k]}" "${extra_plus[@]}" "${args[@]}" >"$log" 2>&1
  rc=$?
  echo "$rc $(( $(date +%s) - start ))" >"$log.rc"
}

for k in "${!names[@]}"; do
  rm -f "$build/${names[$k]}.${seeds[$k]}.log.rc"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$k" &
done
wait

# RESULTS, in file order
pass=0; fail=0; known_fail=0; known_pass=0
failed=()
for k in "${!names[@]}"; do
  name="${names[$k]}"; seed="${seeds[$k]}"
  log="$build/$name.$seed.log"
  rc=255; secs=0
  [ -f "$log.rc" ] && read -r rc secs <"$log.rc"
  if [ "$rc" -eq 0 ] && grep -q "^TEST PASS" "$log"; then result=PASS; else result=FAIL; fi
  if [ "${knowns[$k]}" = known ]; then
    if [ "$result" = PASS ]; then known_pass=$((known_pass + 1)); result="PASS (listed known)"
    else known_fail=$((known_fail + 1)); result="FAIL (known)"; fi
  elif [ "$result" = PASS ]; then pass=$((pass + 1))
  else fail=$((fail + 1)); failed+=("$name"); fi
  if [ "$rc" -eq 124 ]; then line="timed out after ${limit}s"
  else line="$(grep -m1 -E "^TEST (PASS|FAIL)" "$log" 2>/dev/null || echo "no result line, exit $rc")"; fi
  printf '%-20s %-6s %-22s %5ss  %s\n' "$name" "$seed" "$result" "$secs" "$line"
done

echo "SUMMARY pass $pass fail $fail known-fail $known_fail known-pass $known_pass"
if [ "$fail" -ne 0 ]; then echo "FAILED ${failed[*]}"; exit 1; fi
if [ $((pass + known_fail + known_pass)) -eq 0 ]; then echo "no test ran"; exit 1; fi
exit 0
