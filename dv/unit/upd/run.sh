#!/usr/bin/env bash
# Build and run the hc_upd unit testbench
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/upd}
mkdir -p "$build"

tests="loop reuse alloc slots equal full conflict sweep"
seeds="1 2 3 4 5 6 7 8"
passed=0
failed=0

# The RTL is linted clean with -Wall elsewhere. The testbench reference leans on
# implicit integer widths, so lint and style warnings are off for this build.
if ! verilator --binary --timing --assert -j 4 -Wno-fatal -Wno-lint -Wno-style \
    -I"$root/rtl/include" --top-module tb_hc_upd -Mdir "$build/obj" -o tb_hc_upd \
    "$root/rtl/core/hc_upd_recent.v" "$root/rtl/core/hc_upd_pkt.v" \
    "$root/rtl/core/hc_upd_tage.v" "$root/rtl/core/hc_upd_age.v" \
    "$root/rtl/core/hc_upd_wbuf.v" "$root/rtl/core/hc_upd.v" \
    "$root/dv/unit/upd/hc_upd_sva.sv" "$root/dv/unit/upd/tb_hc_upd.sv" \
    > "$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

run() {
  local name=$1
  local log=$2
  shift 2
  "$build/obj/tb_hc_upd" "$@" > "$log" 2>&1
  local status=$?
  if [ $status -eq 0 ] && grep -q "^RESULT .* PASS$" "$log" && ! grep -q "Assertion failed\|%Error" "$log"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name (see $log)"
    grep -m 5 "ERROR\|Assertion\|%Error" "$log"
    failed=$((failed + 1))
  fi
}

for test in $tests; do
  run "$test" "$build/$test.log" +test="$test"
done
for seed in $seeds; do
  run "random seed $seed" "$build/random_$seed.log" +test=random +seed="$seed"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
