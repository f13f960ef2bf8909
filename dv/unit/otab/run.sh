#!/bin/sh
# Build and run the ob_otab unit testbench: run.sh BUILD_DIR
set -eu
build=${1:?usage: run.sh BUILD_DIR}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
# Sources are named relative to the root, so that two copies of the tree give the same
# C++ and the compiler cache serves both.
cd "$root"
jobs=${BUILD_JOBS:-$(nproc)}

# UNIT_CONFIGS, if set, builds and runs only the configurations it names.
wanted() {
  case " ${UNIT_CONFIGS:-FORMAL PNR} " in *" $1 "*) return 0 ;; *) return 1 ;; esac
}

compile() {
  cfg=$1
  wanted "$cfg" || return 0
  verilator --binary --output-groups 0 --assert --timing -Wno-fatal -j "$jobs" \
    +define+OB_CFG_"$cfg" -Irtl \
    --top-module tb_otab -Mdir "$build/$cfg" -o tb_otab \
    "rtl/ob_ram_1rw.v" "rtl/ob_daisy.v" "rtl/ob_plane_pick.v" "rtl/ob_cam_bank.v" "rtl/ob_cam.v" \
    "rtl/ob_otab.v" "rtl/ob_rebuild.v" "dv/checkers/ob_otab_chk.sv" \
    "dv/checkers/ob_otab_bind.sv" "dv/checkers/ob_rebuild_chk.sv" \
    "dv/unit/otab/tb_otab.sv" >"$build/$cfg.build.log" 2>&1 ||
    { cat "$build/$cfg.build.log"; echo "FAIL build $cfg"; exit 1; }
}

run() {
  cfg=$1
  shift
  wanted "$cfg" || return 0
  log="$build/$cfg.$(echo "$*" | tr ' +=' '_..').log"
  if timeout 900 "$build/$cfg/tb_otab" "$@" ${UNIT_PLUSARGS:-} >"$log" 2>&1 && grep -q "tb_otab: PASS" "$log"; then
    echo "PASS $cfg $*"
  else
    echo "FAIL $cfg $* (log $log)"
    tail -20 "$log"
    status=1
    # A mutant run stops at its first failing test
    if [ -n "${UNIT_STOP_ON_FAIL:-}" ]; then exit 1; fi
  fi
}

status=0
compile FORMAL
compile PNR
run FORMAL +mode=directed +seed=1
run FORMAL +mode=random +seed=1 +ops=40000
# Further seeds of the random run outside the ci tier
if [ "${UNIT_TIER:-}" != ci ]; then
  run FORMAL +mode=random +seed=2 +ops=40000
  run FORMAL +mode=random +seed=3 +ops=40000
fi
run PNR +mode=directed +seed=1
run PNR +mode=random +seed=7 +ops=150000
exit $status
