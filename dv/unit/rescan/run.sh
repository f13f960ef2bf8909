#!/bin/sh
# Build and run the ob_rescan unit testbench: run.sh BUILD_DIR
set -eu
build=${1:?usage: run.sh BUILD_DIR}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
# Sources are named relative to the root, so that two copies of the tree give the same
# C++ and the compiler cache serves both.
cd "$root"

verilator --binary --output-groups 0 --assert --timing -Wno-fatal -j 2 -O2 \
  +define+OB_CFG_FORMAL -Irtl \
  --top-module tb_rescan -Mdir "$build/FORMAL" -o tb_rescan \
  "rtl/ob_ram_1rw.v" "rtl/ob_daisy.v" "rtl/ob_rescan_array.v" \
  "rtl/ob_rescan_collect.v" "rtl/ob_rescan_queue.v" "rtl/ob_rescan.v" \
  "dv/checkers/ob_refill_chk.sv" "dv/checkers/ob_collect_chk.sv" \
  "dv/checkers/ob_rescan_chk.sv" "dv/checkers/ob_scan_sum_chk.sv" \
  "dv/unit/rescan/tb_rescan.sv" >"$build/build.log" 2>&1 ||
  { tail -40 "$build/build.log"; echo "FAIL build"; exit 1; }

status=0
run() {
  log="$build/$(echo "$*" | tr ' +=' '_..').log"
  if timeout 600 "$build/FORMAL/tb_rescan" "$@" ${UNIT_PLUSARGS:-} >"$log" 2>&1 && grep -q "tb_rescan: PASS" "$log" &&
    ! grep -q "%Error" "$log"; then
    echo "PASS $* : $(grep '^tb_rescan .* seed' "$log")"
  else
    echo "FAIL $* (log $log)"
    tail -20 "$log"
    status=1
    # A mutant run stops at its first failing test
    if [ -n "${UNIT_STOP_ON_FAIL:-}" ]; then exit 1; fi
  fi
}

for test in basic inc_after_clear hot fill_race worst_drop pin_sub empty_p delete_collected modify_emptied abort_clear inert \
  abort_snap full_side migrate; do
  run +test=$test +seed=1
done
run +test=random +seed=1 +ops=20000
# Further seeds of the random run outside the ci tier
if [ "${UNIT_TIER:-}" != ci ]; then
  run +test=random +seed=2 +ops=20000
  run +test=random +seed=3 +ops=20000
fi
exit $status
