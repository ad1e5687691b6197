#!/usr/bin/env bash
# Build and run the hc_ghr unit testbench on fixed seeds
set -u
cd "$(dirname "$0")/../../.."

build=build/unit/ghr
mkdir -p "$build"

if ! command -v verilator >/dev/null; then
  echo "verilator not found"
  echo "0 passed, 1 failed"
  exit 1
fi

if ! verilator --binary --timing --assert -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Irtl/include \
    -Mdir "$build/obj" --top-module tb_ghr \
    rtl/core/hc_ghr_fold_push.v rtl/core/hc_ghr_fold_tree.v rtl/core/hc_ghr.v dv/unit/ghr/tb_ghr.sv >"$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0

run() {
  local name=$1
  shift
  if "$build/obj/Vtb_ghr" "$@" >"$build/$name.log" 2>&1 && grep -q '^PASS' "$build/$name.log"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name (see $build/$name.log)"
    grep -m 5 ERROR "$build/$name.log"
    failed=$((failed + 1))
  fi
}

run directed +directed
for seed in 1 2 3 4 5 6 7 8; do
  run "seed$seed" "+seed=$seed" +cycles=20000
done
run busy_repair +seed=11 +cycles=20000 +push=90 +repair=40
run rare_repair +seed=12 +cycles=40000 +push=95 +repair=3
run busy_override +seed=13 +cycles=20000 +push=95 +repair=10 +override=80

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
