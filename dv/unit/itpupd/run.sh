#!/usr/bin/env bash
# Build and run the hc_itp_upd unit testbench against its reference of the training rules
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${ITPUPD_BUILD:-$root/build/unit/itpupd}
mkdir -p "$build"
build=$(cd "$build" && pwd)

tests=${ITPUPD_TESTS:-"provider alloc recent sweep_clear arbitration full init aging"}
seeds=${ITPUPD_SEEDS:-"1 2 3 4 5 6 7 8"}
cycles=${ITPUPD_CYCLES:-20000}
passed=0
failed=0

if ! command -v verilator >/dev/null; then
  echo "verilator not found"
  echo "0 passed, 1 failed"
  exit 1
fi

# ITPUPD_RTL names another folder holding the hc_itp_upd sources, for runs
# against a changed copy. UNIT_EXTRA adds Verilator arguments.
unit_extra=()
[ -n "${UNIT_EXTRA:-}" ] && read -r -a unit_extra <<<"$UNIT_EXTRA"
cd "$root" || exit 1
rtl=${ITPUPD_RTL:-rtl/core}

# Flops without a reset start from random values, drawn per run from the seed.
if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -CFLAGS "-std=c++17" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
    -Irtl/include --top-module tb_hc_itp_upd -Mdir "$build/obj" -o tb_hc_itp_upd \
    "$rtl/hc_itp_upd_recent.v" "$rtl/hc_itp_upd_train.v" "$rtl/hc_itp_upd_wbuf.v" \
    "$rtl/hc_itp_upd_age.v" "$rtl/hc_itp_upd.v" \
    "dv/checkers/hc_chk_itp_upd.sv" "dv/unit/itpupd/tb_hc_itp_upd.sv" \
    "dv/unit/itpupd/itp_upd_ref.cc" "${unit_extra[@]}" > "$build/build.log" 2>&1; then
  grep -m 20 -E "%Error|error:" "$build/build.log"
  echo "build failed, see $build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

run() {
  local name=$1
  local log=$2
  local seed=$3
  shift 3
  "$build/obj/tb_hc_itp_upd" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@" > "$log" 2>&1
  local status=$?
  if [ $status -eq 0 ] && grep -q "^RESULT .* PASS$" "$log" && ! grep -q "Assertion failed\|%Error" "$log"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name (see $log)"
    [ $status -gt 128 ] && echo "$name killed by signal $((status - 128))"
    grep -m 5 "ERROR\|Assertion\|%Error" "$log"
    failed=$((failed + 1))
  fi
}

for test in $tests; do
  run "$test" "$build/$test.log" 1 +test="$test"
done
for seed in $seeds; do
  run "random seed $seed" "$build/random_$seed.log" "$seed" +test=random +seed="$seed" +cycles="$cycles"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
