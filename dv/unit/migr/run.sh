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

for config in ${UNIT_CONFIGS:-FULL PNR FORMAL}; do
  [ "$config" = PAIR ] && continue
  dir="$build/$config"
  mkdir -p "$dir"
  define=""
  [ "$config" = FULL ] || define="+define+OB_CFG_$config"
  verilator --binary --output-groups 0 --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -j 2 -O2 --top-module tb_migr $define -Irtl \
    -Mdir "$dir/obj" -o tb_migr \
    "rtl/ob_daisy.v" "rtl/ob_migr.v" "dv/checkers/ob_migr_chk.sv" \
    "dv/unit/migr/tb_migr.sv" > "$dir/build.log" 2>&1 || { tail -30 "$dir/build.log"; echo "FAIL build $config"; exit 1; }
  for seed in $seeds; do
    log="$dir/seed$seed.log"
    if "$dir/obj/tb_migr" +seed="$seed" +migr_unit_bench ${UNIT_PLUSARGS:-} > "$log" 2>&1 && grep -q "^PASS tb_migr" "$log"; then
      echo "PASS $config seed $seed: $(grep '^PASS tb_migr' "$log")"
    else
      tail -30 "$log"
      echo "FAIL $config seed $seed"
      exit 1
    fi
  done
done

# Two whole blocks in the formal configuration, one migrating at every
# marker and one on the cold path, must give the same records.
case " ${UNIT_CONFIGS:-PAIR} " in *" PAIR "*) ;; *) exit 0 ;; esac
dir="$build/PAIR"
mkdir -p "$dir"
verilator --binary --output-groups 0 --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -j 2 -O1 --top-module tb_migr_pair +define+OB_CFG_FORMAL -Irtl \
  -Mdir "$dir/obj" -o tb_migr_pair -f "rtl/ob.f" -f "dv/checkers/checkers.f" \
  "dv/unit/migr/tb_migr_pair.sv" > "$dir/build.log" 2>&1 || { tail -30 "$dir/build.log"; echo "FAIL build PAIR"; exit 1; }
# Every seed runs with markers that also disable and enable instruments, and
# the first seed once more with hot-request changes only.
pair_runs=""
for seed in $seeds; do pair_runs="$pair_runs $seed:8"; done
pair_runs="$pair_runs $(echo $seeds | cut -d' ' -f1):0"
for run in $pair_runs; do
  seed=${run%:*}
  pct=${run#*:}
  log="$dir/seed$seed.enable$pct.log"
  if (cd "$root" && "$dir/obj/tb_migr_pair" +seed="$seed" +enable_pct="$pct" ${UNIT_PLUSARGS:-}) > "$log" 2>&1 &&
     grep -q "^PASS tb_migr_pair" "$log"; then
    echo "PASS PAIR seed $seed enable changes $pct%: $(grep '^PASS tb_migr_pair' "$log")"
  else
    tail -30 "$log"
    echo "FAIL PAIR seed $seed enable changes $pct%"
    exit 1
  fi
done
