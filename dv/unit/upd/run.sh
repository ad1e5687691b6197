#!/usr/bin/env bash
# Build and run the hc_upd unit testbench against the training rules of the reference model
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${UPD_BUILD:-$root/build/unit/upd}
mkdir -p "$build"
build=$(cd "$build" && pwd)

tests=${UPD_TESTS:-"loop reuse alloc slots equal far window_loop full conflict sweep tage wait aging age_period age_enable"}
seeds=${UPD_SEEDS:-"1 2 3 4 5 6 7 8"}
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

# Lint and style warnings are off because the RTL is linted with -Wall by make
# lint and the testbench packs fields with implicit integer widths.
if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    -CFLAGS "-std=c++17 -I$root/dv/model" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
    -Irtl/include --top-module tb_hc_upd -Mdir "$build/obj" -o tb_hc_upd \
    "rtl/core/hc_upd_recent.v" "rtl/core/hc_upd_pkt.v" \
    "rtl/core/hc_upd_tage_slot.v" "rtl/core/hc_upd_tage.v" \
    "rtl/core/hc_upd_age.v" "rtl/core/hc_upd_wbuf.v" "rtl/core/hc_upd.v" \
    "dv/unit/upd/tb_hc_upd.sv" "dv/unit/upd/upd_ref.cc" \
    "dv/model/hc_rules.cc" "${unit_extra[@]}" > "$build/build.log" 2>&1; then
  grep -m 20 -E "%Error|error:" "$build/build.log"
  echo "build failed, see $build/build.log"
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
    [ $status -gt 128 ] && echo "$name killed by signal $((status - 128))"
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
