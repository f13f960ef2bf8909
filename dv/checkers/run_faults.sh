#!/usr/bin/env bash
# Usage: dv/checkers/run_faults.sh [--pnr] [--report] <build-dir> [fault id ...]
set -u

root="$(cd "$(dirname "$0")/../.." && pwd)"
config=full
report_only=0
while [ "${1:-}" = "--pnr" ] || [ "${1:-}" = "--report" ]; do
  if [ "$1" = "--pnr" ]; then config=pnr; else report_only=1; fi
  shift
done
build="${1:?usage: run_faults.sh [--pnr] [--report] <build-dir> [fault id ...]}"
shift
only=" $* "
mkdir -p "$build"
build="$(cd "$build" && pwd)"
table="$root/dv/checkers/faults.tsv"

# COMPILER CACHE
# Every build of the run shares one cache, so a fault recompiles only the
# files that its line changes. The scratch trees differ only in their folder,
# which the base directory takes out of the compile commands.
export CCACHE_DIR="${CCACHE_DIR:-$build/ccache}"
export CCACHE_BASEDIR="${CCACHE_BASEDIR:-$build}"
export CCACHE_SLOPPINESS="${CCACHE_SLOPPINESS:-pch_defines,time_macros,include_file_mtime,include_file_ctime}"

# Scratch builds verilate without the DFG optimizer, whose temporaries are
# numbered across the whole design. With it, two faults of different units
# gave 18 of the 68 C++ files of the top level different text, and without it
# 7, so the rest come from the cache.
verilator_opts="-fno-dfg"

# SCRATCH TREE
# Each run gets its own copy of rtl/, dv/ and sw/, whose register header the
# testbench includes. The copy's test list lets an assertion failure
# continue, so every checker that fires is logged and not only the first one.
# With --pnr the copy builds the layout configuration (256 instruments, two
# engines) instead of the full one.
prepare() {
  local work="$1"
  rm -rf "$work/rtl" "$work/dv" "$work/sw"
  [ "${2:-}" = keep ] || rm -rf "$work"
  mkdir -p "$work"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$work/"
  awk 'BEGIN { OFS = "  " }
       /^#/ || NF < 4 { print; next }
       { $3 = ($3 == "-") ? "+verilator+error+limit+100000" : $3 ",+verilator+error+limit+100000"; print }' \
    "$root/dv/tb/tests.txt" >"$work/dv/tb/tests.txt"
  {
    if [ "$config" = pnr ]; then echo "+define+OB_CFG_PNR"; fi
    echo "$verilator_opts"
    cat "$root/dv/checkers/checkers.f"
  } >"$work/dv/checkers/faults.f"
}

patch_line() {
  python3 "$root/dv/patch_line.py" "$@"
}

# An assertion is named alone for the checker of its line, or as
# checker.assertion. It is matched under that checker's instance.
fired() {
  local logs="$1" checker="$2" assertion="$3"
  if [[ "$assertion" == *.* ]]; then
    checker="${assertion%%.*}"
    assertion="${assertion#*.}"
  fi
  cat $logs 2>/dev/null |
    grep -q "Assertion failed in [^ ]*\.u_${checker#ob_}\.\([^ ]*\.\)*${assertion}:"
}

fired_names() {
  cat $1 2>/dev/null | grep -o "Assertion failed in [^ ]*:" | sed 's/.*\.\([^.]*\):$/\1/' | sort -u
}

# Assertions that fire with the fault and not on the unchanged tree
new_names() {
  comm -23 <(fired_names "$1") <(fired_names "$2") | tr '\n' ' '
}

# Scratch builds compile the model without C++ optimization, because the
# planted-fault tests are short and the compile time dominates.
export MAKEFLAGS="${MAKEFLAGS:-} OPT_FAST=-O0 OPT_GLOBAL=-O0"

# BASELINE
# The tests of the table also run on the unchanged tree, beside the faults.
# An assertion that fails there proves nothing about its fault. The baseline
# is kept for its configuration and sources, and a test of the selected
# lines that it lacks is added to it.
tree_key() {
  (cd "$root" && find rtl sw dv/tb dv/checkers -type f ! -name faults.tsv ! -name run_faults.sh |
    LC_ALL=C sort | xargs sha1sum; echo "$verilator_opts") | sha1sum | cut -c1-12
}

run_baseline() {
  local keep="$1"
  shift
  prepare "$base" "$keep"
  # shellcheck disable=SC2086
  (cd "$base" && bash dv/tb/run_tests.sh "$base/build" dv/checkers/faults.f "$@") \
    >"$base/run.log" 2>&1
  echo "$config $key" >"$base/config"
  rm -rf "$base/build/obj"
}

# FAULTS
run_fault() {
  local id="$1" file="$2" old="$3" new="$4" test="$5"
  local work="$build/$id"
  prepare "$work"
  if ! patch_line "$work/$file" "$old" "$new" >"$work/patch.log" 2>&1; then
    echo "not applied: $(cat "$work/patch.log")" >"$work/result"
  else
    (cd "$work" && bash dv/tb/run_tests.sh "$work/build" dv/checkers/faults.f "$test") \
      >"$work/run.log" 2>&1
    echo "ran" >"$work/result"
  fi
  rm -rf "$work/build/obj"
}

# The baseline and the faults build FAULT_JOBS at a time, the baseline first.
# A baseline of the same configuration and sources is kept and completed.
base="$build/baseline"
jobs_max="${FAULT_JOBS:-2}"
key="$(tree_key)"
selected() {
  awk -F'\t' -v only="$only" '!/^#/ && NF >= 7 && $1 != "id" && (only == "  " || index(only, " " $1 " "))' "$table"
}
# --report only reads the logs of an earlier run.
if [ "$report_only" = 0 ]; then
  keep=keep
  if [ "$only" = "  " ] || [ "$(cat "$base/config" 2>/dev/null)" != "$config $key" ]; then
    keep=""
    rm -rf "$base"
  fi
  missing_tests=()
  for test in $(selected | cut -f7 | sort -u); do
    ls "$base/build/$test".*.log.rc >/dev/null 2>&1 || missing_tests+=("$test")
  done
  if [ "${#missing_tests[@]}" -gt 0 ]; then run_baseline "$keep" "${missing_tests[@]}" & fi
  git -C "$root" rev-parse --short HEAD >"$build/commit" 2>/dev/null || echo unknown >"$build/commit"
fi
ids=()
while IFS=$'\t' read -r id checker assertion file old new test; do
  ids+=("$id")
  [ "$report_only" = 1 ] && continue
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do wait -n; done
  run_fault "$id" "$file" "$old" "$new" "$test" &
done < <(selected)
wait

# RESULTS
# A fault is shown when every assertion of its line fires in its test and
# none of them fires there on the unchanged tree.
if [ "$(cat "$base/config" 2>/dev/null)" != "$config $key" ] ||
  grep -q "SUMMARY build failed" "$base/run.log"; then
  echo "baseline build failed or did not run, see $base"
  exit 1
fi
shown=0
for id in "${ids[@]}"; do
  IFS=$'\t' read -r checker assertions test < <(awk -F'\t' -v id="$id" \
    '$1 == id { print $2 "\t" $3 "\t" $7 }' "$table")
  work="$build/$id"
  logs="$work/build/$test.*.log"
  base_logs="$base/build/$test.*.log"
  status=$(cat "$work/result" 2>/dev/null || echo "no result")
  missing=""
  baseline_hit=""
  for assertion in ${assertions//,/ }; do
    if fired "$base_logs" "$checker" "$assertion"; then baseline_hit="$baseline_hit $assertion"; fi
    if ! fired "$logs" "$checker" "$assertion"; then missing="$missing $assertion"; fi
  done
  if [ "$status" != ran ]; then
    result="not fired, $status"
  elif grep -q "SUMMARY build failed" "$work/run.log"; then
    result="not fired, build failed"
  elif ! ls $logs >/dev/null 2>&1; then
    result="not fired, test $test did not run"
  elif ! ls $base_logs >/dev/null 2>&1; then
    result="not shown, test $test did not run on the unchanged tree"
  elif [ -n "$baseline_hit" ]; then
    result="not shown, fires without the fault:$baseline_hit"
  elif [ -z "$missing" ]; then
    result="fired, also: $(new_names "$logs" "$base_logs")"
    shown=$((shown + 1))
  else
    result="not fired:$missing, fired instead: $(new_names "$logs" "$base_logs")"
  fi
  printf '%-4s %-14s %-34s %-18s %s\n' "$id" "$checker" "$assertions" "$test" "$result"
done

echo "SUMMARY $config faults fired $shown of ${#ids[@]} on commit $(cat "$build/commit" 2>/dev/null) (sources $key)"
[ "${#ids[@]}" -gt 0 ] && [ "$shown" -eq "${#ids[@]}" ]
