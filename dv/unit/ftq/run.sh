#!/usr/bin/env bash
# Build and run the hc_ftq unit testbench against its model
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${FTQ_BUILD:-$root/build/unit/ftq}
seeds=${FTQ_SEEDS:-"1 2 3 4 5 6 7 8 9 10"}
cycles=${FTQ_CYCLES:-20000}

mkdir -p "$build"
build=$(cd "$build" && pwd)
passed=0
failed=0

if ! command -v verilator >/dev/null; then
  echo "verilator not found"
  echo "0 passed, 1 failed"
  exit 1
fi

# Sources go to Verilator by relative path, so that the file names it writes
# into the C++ are alike in every copy of the tree and ccache can reuse the
# objects. UNIT_EXTRA adds Verilator arguments.
unit_extra=()
[ -n "${UNIT_EXTRA:-}" ] && read -r -a unit_extra <<<"$UNIT_EXTRA"
cd "$root" || exit 1

if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -Irtl/include --top-module tb_ftq -Mdir "$build/obj" -o tb_ftq \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
    "dv/unit/ftq/ftq_model_pkg.sv" \
    "rtl/common/hc_ram_1r1w.v" \
    "rtl/core/hc_ftq_first_free.v" \
    "rtl/core/hc_ftq_fetch.v" \
    "rtl/core/hc_ftq.v" \
    "dv/unit/ftq/tb_ftq.sv" "${unit_extra[@]}" >"$build/compile.log" 2>&1; then
  cat "$build/compile.log"
  echo "build failed, see $build/compile.log"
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
    [ $status -gt 128 ] && echo "$name killed by signal $((status - 128))"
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
