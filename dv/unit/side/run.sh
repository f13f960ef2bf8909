#!/bin/sh
set -eu

build=${1:?usage: run.sh BUILD_DIR}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
# Sources are named relative to the root, so that two copies of the tree give the same
# C++ and the compiler cache serves both.
cd "$root"

compile() {
  out=$1
  shift
  verilator --binary --output-groups 0 --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "${BUILD_JOBS:-$(nproc)}" -CFLAGS -O1 \
    -Mdir "$out" -Irtl "$@" > "$out.build.log" 2>&1 ||
    { tail -40 "$out.build.log"; echo "$(basename "$out"): build failed"; exit 1; }
}

run() {
  out=$1
  name=$2
  "$out/$name" +seed=1 ${UNIT_PLUSARGS:-} > "$out.log" 2>&1 || { tail -40 "$out.log"; echo "$name $out: FAIL"; exit 1; }
  grep -q "$name: .*PASS" "$out.log" || { tail -40 "$out.log"; echo "$name $out: no pass line"; exit 1; }
  grep "$name:" "$out.log"
}

# RANKER
compile "$build/rank" --top-module tb_rank -o tb_rank "rtl/ob_rank.v" "dv/unit/side/tb_rank.sv"
run "$build/rank" tb_rank

# SIDE DATAPATH
for config in ${UNIT_CONFIGS:-formal full}; do
  case $config in
    formal) defines=+define+OB_CFG_FORMAL ;;
    full) defines= ;;
  esac
  compile "$build/$config" --top-module tb_side -o tb_side $defines \
    "rtl/ob_rank.v" "rtl/ob_side_acc.v" "rtl/ob_side_decide.v" \
    "rtl/ob_side_update.v" "rtl/ob_side_lane.v" "rtl/ob_side.v" \
    "dv/checkers/ob_book_chk.sv" "dv/unit/side/tb_side.sv"
  run "$build/$config" tb_side
done
