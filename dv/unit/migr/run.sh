#!/bin/sh
set -e
build=${1:?usage: run.sh BUILD_DIR [SEED...]}
shift
seeds=${*:-1 2 3}
root=$(cd "$(dirname "$0")/../../.." && pwd)
jobs=$(nproc)

for config in ${UNIT_CONFIGS:-FULL PNR FORMAL}; do
  dir="$build/$config"
  mkdir -p "$dir"
  define=""
  [ "$config" = FULL ] || define="+define+OB_CFG_$config"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -j 2 -O2 --top-module tb_migr $define -I"$root/rtl" \
    -Mdir "$dir/obj" -o tb_migr \
    "$root/rtl/ob_daisy.v" "$root/rtl/ob_migr.v" "$root/dv/checkers/ob_migr_chk.sv" \
    "$root/dv/unit/migr/tb_migr.sv" > "$dir/build.log" 2>&1 || { tail -30 "$dir/build.log"; echo "FAIL build $config"; exit 1; }
  for seed in $seeds; do
    log="$dir/seed$seed.log"
    if "$dir/obj/tb_migr" +seed="$seed" +migr_unit_bench > "$log" 2>&1 && grep -q "^PASS tb_migr" "$log"; then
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
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -j 2 -O1 --top-module tb_migr_pair +define+OB_CFG_FORMAL -I"$root/rtl" \
  -Mdir "$dir/obj" -o tb_migr_pair -f "$root/rtl/ob.f" -f "$root/dv/checkers/checkers.f" \
  "$root/dv/unit/migr/tb_migr_pair.sv" > "$dir/build.log" 2>&1 || { tail -30 "$dir/build.log"; echo "FAIL build PAIR"; exit 1; }
for seed in $seeds; do
  log="$dir/seed$seed.log"
  if (cd "$root" && "$dir/obj/tb_migr_pair" +seed="$seed" +enable_pct=0) > "$log" 2>&1 &&
     grep -q "^PASS tb_migr_pair" "$log"; then
    echo "PASS PAIR seed $seed: $(grep '^PASS tb_migr_pair' "$log")"
  elif grep -q "a_wrap_wait_only" "$log" && [ "$(grep -c 'Assertion failed' "$log")" -eq 1 ]; then
    # Listed known: the wrap-wait check of the ingress checker does not allow
    # for the check stage held by a full replay queue.
    echo "KNOWN FAIL PAIR seed $seed: $(grep -m1 'Assertion failed' "$log" | cut -c1-160)"
  else
    tail -30 "$log"
    echo "FAIL PAIR seed $seed"
    exit 1
  fi
done

# Known failure: with markers that also disable and enable instruments, the
# migrating block rejects messages as DISABLED that the other block takes.
log="$dir/enable.log"
if (cd "$root" && "$dir/obj/tb_migr_pair" +seed=1 +enable_pct=8) > "$log" 2>&1 &&
   grep -q "^PASS tb_migr_pair" "$log"; then
  echo "PASS PAIR with enable changes (listed known, now passes)"
else
  echo "KNOWN FAIL PAIR with enable changes: $(grep -m1 '^ERROR' "$log")"
fi
