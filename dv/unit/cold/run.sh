#!/bin/sh
set -e
build=${1:?usage: run.sh BUILD_DIR [SEED...]}
shift
seeds=${*:-1 2 3}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
# Sources are named relative to the root, so that two copies of the tree give the same
# C++ and the compiler cache serves both.
cd "$root"
jobs=${BUILD_JOBS:-$(nproc)}

for config in ${UNIT_CONFIGS:-FORMAL PNR}; do
  dir="$build/$config"
  mkdir -p "$dir"
  verilator --binary --output-groups 0 --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -j "$jobs" -O2 --top-module tb_cold \
    +define+OB_CFG_$config -Irtl -y rtl \
    -Mdir "$dir/obj" -o tb_cold \
    "rtl/ob_cold.v" "dv/checkers/ob_cold_chk.sv" "dv/unit/cold/tb_cold.sv" \
    > "$dir/build.log" 2>&1 || { tail -30 "$dir/build.log"; echo "FAIL build $config"; exit 1; }
  for seed in $seeds; do
    log="$dir/seed$seed.log"
    if "$dir/obj/tb_cold" +seed="$seed" ${UNIT_PLUSARGS:-} > "$log" 2>&1 && grep -q "^PASS tb_cold" "$log"; then
      echo "PASS $config seed $seed: $(grep 'records checked' "$log")"
    else
      tail -30 "$log"
      echo "FAIL $config seed $seed"
      exit 1
    fi
  done
done
