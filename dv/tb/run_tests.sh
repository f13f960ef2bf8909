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
echo "BUILD verilator into $build ${extra_args[*]}"
if ! verilator --binary --timing --assert -Wno-fatal --top-module tb_top --timescale 1ns/1ps \
    --x-assign unique --x-initial unique -O2 -j "$jobs" -Mdir "$build/obj" -o Vtb_top \
    -f rtl/ob.f "${extra_args[@]}" -f dv/tb/tb.f >"$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "SUMMARY build failed"
  exit 1
fi

pass=0; fail=0; known_fail=0; known_pass=0
failed=()
while read -r name seed plusargs known _; do
  [ -z "${name:-}" ] && continue
  case "$name" in \#*) continue ;; esac
  if [ "${#only[@]}" -gt 0 ]; then
    hit=0; for t in "${only[@]}"; do [ "$t" = "$name" ] && hit=1; done
    [ "$hit" = 1 ] || continue
  fi
  args=()
  if [ "$plusargs" != "-" ]; then IFS=',' read -r -a args <<<"$plusargs"; fi
  log="$build/$name.$seed.log"
  start=$(date +%s)
  timeout 3600 "$build/obj/Vtb_top" +TEST="$name" +SEED="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" "${args[@]}" >"$log" 2>&1
  rc=$?
  secs=$(( $(date +%s) - start ))
  if [ "$rc" -eq 0 ] && grep -q "^TEST PASS" "$log"; then result=PASS; else result=FAIL; fi
  if [ "$known" = known ]; then
    if [ "$result" = PASS ]; then known_pass=$((known_pass + 1)); result="PASS (listed known)"
    else known_fail=$((known_fail + 1)); result="FAIL (known)"; fi
  elif [ "$result" = PASS ]; then pass=$((pass + 1))
  else fail=$((fail + 1)); failed+=("$name"); fi
  line="$(grep -m1 -E "^TEST (PASS|FAIL)" "$log" || echo "no result line, exit $rc")"
  printf '%-20s %-6s %-22s %5ss  %s\n' "$name" "$seed" "$result" "$secs" "$line"
done <dv/tb/tests.txt

echo "SUMMARY pass $pass fail $fail known-fail $known_fail known-pass $known_pass"
if [ "$fail" -ne 0 ]; then echo "FAILED ${failed[*]}"; exit 1; fi
if [ $((pass + known_fail + known_pass)) -eq 0 ]; then echo "no test ran"; exit 1; fi
exit 0
