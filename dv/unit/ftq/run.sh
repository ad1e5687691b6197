#!/usr/bin/env bash
# Build and run the hc_ftq unit testbench against its model
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${FTQ_BUILD:-$root/build/unit/ftq}
seeds=${FTQ_SEEDS:-"1 2 3 4 5 6 7 8 9 10"}
cycles=${FTQ_CYCLES:-20000}
here=$root/dv/unit/ftq

mkdir -p "$build"
passed=0
failed=0

if ! command -v verilator >/dev/null; then
  echo "verilator not found"
  echo "0 passed, 1 failed"
  exit 1
fi

if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -I"$root/rtl/include" --top-module tb_ftq -Mdir "$build/obj" -o tb_ftq \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
    "$here/ftq_model_pkg.sv" \
    "$root/rtl/common/hc_ram_1r1w.v" \
    "$root/rtl/core/hc_ftq_first_free.v" \
    "$root/rtl/core/hc_ftq_fetch.v" \
    "$root/rtl/core/hc_ftq.v" \
    "$here/tb_ftq.sv" >"$build/compile.log" 2>&1; then
  cat "$build/compile.log"
  echo "0 passed, 1 failed"
  exit 1
fi

run_test() {
  local name=$1
  shift
  local log="$build/$name.log"
  "$build/obj/tb_ftq" "$@" >"$log" 2>&1
  local status=$?
  if [ $status -eq 0 ] && grep -q "^TEST PASSED" "$log" && ! grep -q "Assertion failed\|%Error" "$log"; then
    passed=$((passed + 1))
    echo "PASS $name"
  else
    failed=$((failed + 1))
    echo "FAIL $name (log $log)"
    grep -m 10 "ERROR\|Assertion\|%Error" "$log"
  fi
}

run_test throughput +test=throughput +seed=1 +verilator+seed+1 +verilator+rand+reset+2
for test in full flush errors wrap; do
  run_test "$test" +test="$test" +seed=1 +verilator+seed+1 +verilator+rand+reset+2
done
for seed in $seeds; do
  run_test "random_$seed" +test=random +seed="$seed" +cycles="$cycles" \
    +verilator+seed+"$seed" +verilator+rand+reset+2
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
