#!/usr/bin/env bash
# Top-level tests: builds the testbench once with Verilator and runs every test on fixed seeds.
# Usage: dv/run_tests.sh [name filter, a grep pattern]; BUILD_DIR overrides build/tb
# COVERAGE=1 builds with coverage and leaves one data file per test in the log folder
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/tb}
logs=$build/logs
traces=$root/dv/tests/cases/traces
cases=$root/dv/tests/cases/tb
filter=${1:-.}
jobs=${JOBS:-$(nproc)}

mkdir -p "$logs"
cd "$root" || exit 1

# Build
model_sources=$(ls dv/model/*.cc | grep -v -e hc_model_run.cc -e selftest.cc)
checkers=()
if [ -f dv/checkers/hc_checkers.f ]; then
  checkers=(-f dv/checkers/hc_checkers.f)
fi
coverage=()
if [ "${COVERAGE:-0}" = 1 ]; then
  coverage=(--coverage-line --coverage-user dv/tb/coverage.vlt)
  rm -f "$logs"/*.dat
fi
echo "building testbench in $build"
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --timescale 1ns/1ps -j "$jobs" \
    --top-module tb_top -Mdir "$build/obj" -o Vtb_top "${coverage[@]}" \
    -CFLAGS "-O2 -I$root/dv/model" \
    -f rtl/hc_bpu.f "${checkers[@]}" dv/tb/hc_tb_pkg.sv dv/tb/tb_top.sv $model_sources \
    >"$logs/build.log" 2>&1; then
  grep -m 20 -E "%Error|error:" "$logs/build.log"
  echo "build failed, see $logs/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# Test list: name, seed, arguments
tests=()
for trace in "$traces"/*.btr "$cases/bringup.btr"; do
  name=$(basename "$trace" .btr)
  tests+=("single_$name|1|+prog0=${trace%.btr} +records=3000")
done

four_a="+prog0=$traces/quicksort +prog1=$traces/fnptr +prog2=$traces/interp +prog3=$traces/pair"
four_b="+prog0=$traces/crc32 +prog1=$traces/listwalk +prog2=$traces/strsearch +prog3=$traces/calls"
four_c="+prog0=$traces/matmul +prog1=$traces/ackermann +prog2=$traces/sieve +prog3=$traces/period4"
holds="+ready=600 +hold_on=50 +hold_off=100"
fast="+ready=1000 +hold_on=0 +replay=0 +resolve_max=3 +retire_min=1 +retire_max=2 +flush_min=1 +flush_max=3"

tests+=(
  "four_thread_a|2|$four_a +records=2000 $holds"
  "four_thread_b|3|$four_b +records=2000 $holds"
  "four_thread_c|4|$four_c +records=2000 $holds +replay=30"
  "zero_bubble|5|+prog0=$cases/hotloop $fast +measure_bubbles"
  "pool_full|6|$four_a +records=1500 +ready=800 +hold_on=200 +hold_off=20 +retire_min=20 +retire_max=80 +retire_rate=300 +idle=3 +need_occupancy=64"
  "flush_grant|7|+prog0=$traces/period4 +prog1=$traces/listwalk +records=2000 +flush_min=1 +flush_max=3 +need_flush_grant=20"
  "slot1_flush|8|+prog0=$cases/twocond +records=3000 +need_slot1=5"
  "rvc_calls|9|+prog0=$traces/fnptr +prog1=$cases/rvcall +records=3000 +need_rvc_calls=50 +need_rvc_returns=50"
  "replay_reuse|10|+prog0=$traces/quicksort +prog1=$cases/bringup +records=2000 +replay=100 +need_replay_resolved=20 +need_reuse=20"
  "reset_traffic|11|+test=reset $four_b +records=1500"
  "btb_miss_loop|12|+prog0=$cases/hotloop +records=400 +retire_min=60 +retire_max=100 +flush_min=1 +flush_max=2 +replay=0 +need_mispredicts=8"
  "protocol_errors|13|$four_c +records=1500 +errors=20 +need_errors=100"
  "apb|14|+test=apb +prog0=$cases/bringup +prog1=$cases/rvcall"
  "pred_en|15|+test=pred_en $four_a +records=2000"
  "program_switch|17|+prog0=$traces/quicksort +switch0=$traces/crc32 +prog1=$traces/sieve +switch1=$traces/matmul +records=2000 +need_switches=2 +need_not_branch=3"
  "repair_latency|32|+prog0=$traces/period4 $fast +records=4000 +measure_repair"
  "throughput|16|+test=throughput +prog0=$cases/stream +prog1=$cases/stream +prog2=$cases/stream +prog3=$cases/stream $fast +wrong_resolve=0"
  "ras_call_return|18|+prog0=$cases/leafcall $fast +need_call_return=300 +need_returns=1000"
  "ras_wrong_path|19|+prog0=$traces/fnptr +prog1=$traces/calls +records=3000 +flush_min=10 +flush_max=40 +need_wrong_calls=50 +need_wrong_returns=20 +need_call_flushes=5 +need_return_flushes=5"
  "ras_overflow|20|+prog0=$traces/calls +records=6000 +need_depth=17 +need_overflow_mispredicts=5"
  "ras_deep_recursion|21|+prog0=$traces/ackermann +records=6000 +replay=30 +need_depth=40 +need_deep_returns=500"
  "ras_four_thread|22|+prog0=$traces/fnptr +prog1=$traces/calls +prog2=$traces/ackermann +prog3=$traces/quicksort +records=6000 $holds +need_returns=50"
  "ras_en|23|+test=ras_en +prog0=$traces/fnptr +prog1=$traces/calls +prog2=$cases/leafcall +prog3=$cases/rvcall +records=4000 $holds +need_btb_returns=200 +need_ras_differs=20"
  "btb_sets|33|+prog0=$cases/btbsets +prog1=$cases/btbsets +prog2=$cases/btbsets +prog3=$cases/btbsets $holds +need_way1_hits=20 +need_way2_hits=20 +need_way3_hits=20 +need_btb_evictions=20"
  "kind_rewrite|34|+prog0=$cases/swapjump +switch0=$cases/swapcond +prog1=$cases/swapjump +switch1=$cases/swapcond +need_switches=2 +need_kind_rewrites=2"
  "ram_seed|35|$four_b +records=1000 $holds +ram_seed=977"
)

# Return misprediction rate with the stack and without it
seed=24
for program in calls fnptr ackermann quicksort; do
  records=6000
  [ $program = quicksort ] && records=10000
  measure="+prog0=$traces/$program +records=$records +measure_returns +need_returns=200"
  tests+=("returns_on_$program|$seed|$measure")
  tests+=("returns_off_$program|$((seed + 1))|$measure +ctrl=b +need_btb_returns=100")
  seed=$((seed + 2))
done

# Run
passed=0
failed=0
for entry in "${tests[@]}"; do
  IFS='|' read -r name seed args <<<"$entry"
  echo "$name" | grep -q -E "$filter" || continue
  log=$logs/$name.log
  # shellcheck disable=SC2086
  "$build/obj/Vtb_top" +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" $args \
    +verilator+coverage+file+"$logs/$name.dat" >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^PASS " "$log"; then
    passed=$((passed + 1))
    extra=$(grep -m 1 -E "^target1 |^returns [^ ]+ executed=|fraction" "$log")
    printf "PASS %-22s seed %-3s %s\n" "$name" "$seed" "$extra"
  else
    failed=$((failed + 1))
    reason=$(grep -m 1 -E "^FAIL |%Error|Assertion" "$log")
    printf "FAIL %-22s seed %-3s %s\n" "$name" "$seed" "${reason:-exit status $status, see $log}"
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
