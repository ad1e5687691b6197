#!/usr/bin/env bash
# Build and run the hc_ghr unit testbench against its history model
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${GHR_BUILD:-$root/build/unit/ghr}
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

# Lint and style warnings are off because make lint covers the RTL with -Wall
if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
    -Irtl/include --top-module tb_ghr -Mdir "$build/obj" -o tb_ghr \
    "rtl/core/hc_ghr_fold_push.v" "rtl/core/hc_ghr_fold_tree.v" \
    "rtl/core/hc_ghr.v" "dv/unit/ghr/tb_ghr.sv" "dv/unit/ghr/ghr_ref.cc" "${unit_extra[@]}" >"$build/build.log" 2>&1; then
  grep -m 20 -E "%Error|error:" "$build/build.log"
  echo "build failed, see $build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

run() {
  local name=$1
  shift
  local log=$build/$name.log
  "$build/obj/tb_ghr" +verilator+rand+reset+2 "$@" >"$log" 2>&1
  local status=$?
  if [ $status -eq 0 ] && grep -q '^PASS' "$log" && ! grep -q 'ERROR\|%Error\|Assertion failed' "$log"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name (see $log)"
    [ $status -gt 128 ] && echo "$name killed by signal $((status - 128))"
    grep -m 5 'ERROR\|%Error\|Assertion failed' "$log"
    failed=$((failed + 1))
  fi
}

run directed +directed +seed=1 +verilator+seed+1
for seed in 1 2 3 4; do
  run "seed$seed" +seed=$seed +verilator+seed+$seed +cycles=20000 +min_wraps=1
done
run long +seed=5 +verilator+seed+5 +cycles=40000 +flush=4 +min_wraps=4
run single_thread +seed=6 +verilator+seed+6 +cycles=20000 +threads=1 +flush=6 +override=40 +min_wraps=10
run busy_flush +seed=11 +verilator+seed+11 +cycles=20000 +push=90 +flush=40 +override=30
run busy_override +seed=13 +verilator+seed+13 +cycles=20000 +push=95 +flush=10 +override=80
run mid_reset +seed=14 +verilator+seed+14 +cycles=12000 +reset_at=6000 +flush=15 +restart=5

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
