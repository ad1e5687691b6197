#!/usr/bin/env bash
# Top-level tests on fixed seeds
# Usage: dv/run_tests.sh [test name pattern, as for grep -E]
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
mode=run
if [ "${1:-}" = --manifest ]; then
  mode=manifest
  shift
fi
filter=${1:-.}
if [ -n "${1:-}" ]; then
  coverage_on=${COVERAGE:-0}
else
  coverage_on=${COVERAGE:-1}
fi
if [ "$coverage_on" = 1 ]; then
  build=${BUILD_DIR:-$root/build/coverage}
else
  build=${BUILD_DIR:-$root/build/tb}
fi
logs=$build/logs
traces=$root/dv/tests/cases/traces
cases=$root/dv/tests/cases/tb
jobs=${JOBS:-$(nproc)}

# TB_OPT sets the optimization of the generated code, for builds that must compile fast.
# Verilator hands a coverage build's levels to make as separate words, so there it must
# be a single -O option.
opt=${TB_OPT:--O2}
if [ $mode = run ] && [ "$coverage_on" = 1 ] && ! [[ $opt =~ ^-O[0-9A-Za-z]*$ ]]; then
  echo "TB_OPT='$opt' does not suit a coverage build, which takes one -O option such as -O0"
  echo "0 passed, 1 failed"
  exit 1
fi

cd "$root" || exit 1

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

# Programs moved high, two of them across a 2 MB target region boundary, so that every address
# bit differs between threads
high="+prog0=$traces/fnptr +place0=ffffffdfff00 +prog1=$traces/calls +place1=5555555fff80"
high+=" +prog2=$traces/ackermann +place2=aaaaaaaa8000 +prog3=$traces/quicksort"
# farcall has code segments 2 MB and 8 MB above .text, and every segment moves with its program
high_far="+prog0=$traces/farcall +place0=5555555fff80 +prog1=$traces/farcall +place1=aaaaaaa00000"
high_far+=" +prog2=$traces/farcall +prog3=$traces/vdispatch +place3=7ffffffe0000"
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
  "repair_latency|32|+prog0=$traces/strsearch $fast +records=4000 +measure_repair"
  "throughput|16|+test=throughput +prog0=$cases/stream +prog1=$cases/stream +prog2=$cases/stream +prog3=$cases/stream $fast +wrong_resolve=0"
  "ras_call_return|18|+prog0=$cases/leafcall $fast +need_call_return=300 +need_returns=1000"
  "ras_wrong_path|19|+prog0=$traces/fnptr +prog1=$traces/calls +records=3000 +flush_min=10 +flush_max=40 +need_wrong_calls=50 +need_wrong_returns=20 +need_call_flushes=5 +need_return_flushes=5"
  "ras_overflow|20|+prog0=$traces/calls +records=6000 +need_depth=17 +need_overflow_mispredicts=5"
  "ras_deep_recursion|21|+prog0=$traces/ackermann +records=6000 +replay=30 +need_depth=40 +need_deep_returns=500"
  "ras_four_thread|22|+prog0=$traces/fnptr +prog1=$traces/calls +prog2=$traces/ackermann +prog3=$traces/quicksort +records=6000 $holds +need_returns=50"
  "ras_en|23|+test=ras_en +prog0=$traces/fnptr +prog1=$traces/calls +prog2=$cases/leafcall +prog3=$cases/rvcall +records=4000 $holds +need_btb_returns=200 +need_ras_differs=20"
  "btb_sets|33|+prog0=$cases/btbsets +prog1=$cases/btbsets +prog2=$cases/btbsets +prog3=$cases/btbsets $holds +need_way1_hits=20 +need_way2_hits=20 +need_way3_hits=20 +need_btb_evictions=20"
  "kind_rewrite|34|+prog0=$cases/swapjump +switch0=$cases/swapcond +prog1=$cases/swapjump +switch1=$cases/swapcond +need_switches=2 +need_kind_rewrites=2"
  "window_loop|37|+prog0=$cases/windowloop"
  "ram_seed|35|$four_b +records=1000 $holds +ram_seed=977"
  "high_address|38|$high +records=3000 $holds"
  "high_address_far|59|$high_far +records=3000 $holds"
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

# Tagged tables: each table providing on a loop whose exit needs its history length
providers=("1 $traces/period4 2000" "2 $cases/period10 2000" "3 $traces/period20 2000"
           "4 $cases/period50 3000" "5 $traces/period100 4000" "6 $cases/period250 8000"
           "7 $traces/period500 12000")
for entry in "${providers[@]}"; do
  read -r table pattern records <<<"$entry"
  loop="+prog0=$pattern +prog1=$pattern +prog2=$pattern +prog3=$pattern +records=$records"
  [ "$table" = 7 ] && loop+=" +need_fold_wrap=1000"
  tests+=("provider_t$table|$((50 + table))|$loop +measure_providers +need_provider$table=10")
done

# The exit of exit8 stays in T2 once its entry is believed, one slot per iteration. 3,000 lines
# are 150 iterations a thread, and asking for half of the 600 exits leaves room for the climb
# to T2 and for a longer table that keeps a warm-up entry through one four-iteration group.
exit8="+prog0=$cases/exit8 +prog1=$cases/exit8 +prog2=$cases/exit8 +prog3=$cases/exit8"
tests+=("provider_t2_exit8|58|$exit8 +records=3000 +measure_providers +need_provider2=300")

tests+=(
  "tage_en|40|+test=tage_en $four_b +records=2000 $holds +age_period=6 +need_sweeps=1"
  "override_cost|41|+prog0=$traces/period4 $fast +records=3000 +measure_override +need_overrides=200"
  "write_wait|42|+prog0=$cases/alternate $fast +measure_wait +need_grant_stalls=1"
  "write_wait_aging|43|+prog0=$cases/alternate $fast +age_period=4 +measure_wait +need_grant_stalls=1 +need_sweeps=2"
  "sweep_wait|36|+prog0=$cases/period250 $fast +records=20000 +age_period=0 +measure_wait +measure_sweep_wait +need_sweeps=15 +need_rows_met=1"
  "age_meet|44|$four_a +records=3000 +age_period=4 +need_sweeps=2 +need_age_meets=3"
  "cross_thread_row|45|+prog0=$cases/twin0 +prog1=$cases/twin1 $fast +need_cross_allocs=5"
  "oldest_flush|46|$four_a $fast +records=2000 +need_oldest_buffered=20"
  "throughput_hotloop|47|+test=throughput +prog0=$cases/hotloop +prog1=$cases/hotloop +prog2=$cases/hotloop +prog3=$cases/hotloop $fast +wrong_resolve=0 +warmup=2800 +window=2400"
  "repair_others|48|$four_b $fast +records=3000 +measure_others"
  "restart_retire|49|$four_b +records=1500 +restart_retires=5 +need_restart_retires=5"
  "outside_cut|39|$four_a +records=2000 +outside=20 +need_outside_flushes=20"
)

# Indirect-target predictor: the indirect workloads on four threads, the BPU with the predictor
# disabled, and a directed test for each corner case
itp_four_a="+prog0=$traces/vdispatch +prog1=$traces/threaded +prog2=$traces/callbacks +prog3=$traces/farcall"
itp_four_b="+prog0=$traces/indhist11 +prog1=$traces/indhist25 +prog2=$traces/indhist57 +prog3=$traces/indhist127"
itp_four_c="+prog0=$traces/indhist285 +prog1=$traces/fnptr +prog2=$traces/interp +prog3=$traces/vdispatch"
itp_mix="+prog0=$cases/indcall +prog1=$cases/indrand +prog2=$cases/twoind +prog3=$cases/tagejump"
tests+=(
  "itp_four_a|90|$itp_four_a +records=2000 $holds"
  "itp_four_b|91|$itp_four_b +records=2000 $holds"
  "itp_four_c|92|$itp_four_c +records=2000 $holds +replay=30"
  "itp_no_itp|93|$itp_four_a +records=2000 $holds +no_itp"
  "itp_handle_reuse|94|+prog0=$cases/indcall $fast +need_itp_reuse=100"
  "itp_reset_traffic|95|+test=itp_reset $itp_mix +records=1500 +need_itp_reset_overrides=1 +need_itp_first_lookups=1 +need_itp_stale_reads=100 +need_itp_stale_last=1"
  "itp_hot_loop|96|+prog0=$cases/indloop $fast +need_itp_row_meets=20 +itp_max_dropped=0"
  "itp_far|97|+prog0=$cases/farjump +need_itp_far_hits=100 +need_itp_far_misses=2"
  "itp_far_off|98|+prog0=$cases/farjump +no_itp +need_itp_far_misses=100"
  "itp_zero_tag|99|+prog0=$cases/zerotag +place0=2022000 +need_itp_zero_tags=100"
  "itp_end_moved|100|+prog0=$cases/tagejump +need_itp_end_moved=20"
  "itp_flush_override|101|+prog0=$cases/indcall +prog1=$cases/twoind +itp_flush_override=40 +need_itp_flush_overrides=20"
  "itp_age_meet|102|$itp_mix +itp_age_period=2 +need_itp_sweeps=2 +need_itp_age_meets=3 +need_itp_age_row_meets=1"
  "itp_two_slots|103|+prog0=$cases/twoind +need_itp_two_slots=100"
  "itp_call_ras|104|+prog0=$cases/indcall +need_ind_overrides=200 +need_itp_call_returns=200"
  "itp_apb|105|+test=itp_apb +prog0=$cases/indloop +need_itp_en_masked=20 +need_itp_write_meets=1 +need_itp_age_busy_reads=1"
  "itp_dropped|106|+prog0=$cases/indrand +prog1=$cases/indrand +prog2=$cases/indrand +prog3=$cases/indrand $fast +retire_gate=300 +retire_open=100 +itp_age_period=0 +need_itp_drops=1"
  "itp_override_cost|107|+prog0=$cases/indcall $fast +measure_ind_override +need_ind_overrides=200"
  "itp_throughput|108|+test=throughput +prog0=$cases/indhot +prog1=$cases/indhot +prog2=$cases/indhot +prog3=$cases/indhot $fast +wrong_resolve=0 +need_itp_hits=1000"
  "itp_alloc_retire_meet|109|$itp_mix $fast +itp_meet=50 +need_itp_meets=20 +need_itp_meet_stale=5 +need_itp_meet_kept=10"
)

# Targets 2 and 3: conditional MPKI over the first lines of every trace, against the
# immediate-update reference and, on four threads, against each trace run alone. New traces
# go at the end of the list, so that the traces already there keep their seeds.
mpki_records=20000
mpki_traces=(ackermann calls crc32 fnptr interp listwalk matmul pair period100 period20 period4
             period500 quicksort sieve strsearch bstree editdist hashprobe heapsort lzpack
             vdispatch threaded callbacks farcall indhist11 indhist25 indhist57 indhist127 indhist285)
seed=60
for name in "${mpki_traces[@]}"; do
  tests+=("mpki_$name|$seed|+prog0=$traces/$name +records=$mpki_records @reference")
  seed=$((seed + 1))
done
tests+=(
  "mpki_four_a|80|$four_a +records=$mpki_records @alone"
  "mpki_four_b|81|$four_b +records=$mpki_records @alone"
  "mpki_four_c|82|$four_c +records=$mpki_records @alone"
  "mpki_four_d|83|$itp_four_a +records=$mpki_records @alone"
)

# Predictor targets 2 to 4: indirect-target MPKI against the immediate-update reference, the same
# run with the predictor disabled where targets depend on history, and four threads against each
# thread alone. A disabled run takes the seed of its enabled run.
itp_mpki_traces=(fnptr interp vdispatch threaded callbacks farcall indhist11 indhist25 indhist57
                 indhist127 indhist285)
itp_history_traces=(interp vdispatch threaded indhist11 indhist25 indhist57 indhist127 indhist285)
seed=110
for name in "${itp_mpki_traces[@]}"; do
  tests+=("itp_mpki_$name|$seed|+prog0=$traces/$name +records=$mpki_records @itp_reference")
  for history in "${itp_history_traces[@]}"; do
    [ "$history" = "$name" ] &&
      tests+=("itp_off_$name|$seed|+prog0=$traces/$name +records=$mpki_records +no_itp @itp_enabled")
  done
  seed=$((seed + 1))
done
tests+=(
  "itp_mpki_four_a|130|$itp_four_a +records=$mpki_records @itp_alone"
  "itp_mpki_four_b|131|$itp_four_b +records=$mpki_records @itp_alone"
  "itp_mpki_four_c|132|$itp_four_c +records=$mpki_records @itp_alone"
)

# Reference MPKI, mispredictions and instructions of the first N lines of a trace, which are
# the lines the testbench retires with +records=N
reference_mpki() {
  local base=$1 cut=$build/mpki/$(basename "$1")
  [ -n "$runner" ] || return 1
  awk -v last="$mpki_records" '/^#/ || /^start/ { print; next }
    /^end/ { print; exit }
    { if (lines <= last) { print; lines++ } else { print "end", $1, 0; exit } }' \
    "$base.btr" >"$cut.btr" || return 1
  cp "$base.img" "$cut.img" || return 1
  "$runner" "$cut" | awk 'NR == 1 { for (i = 1; i <= NF; i++) column[$i] = i; next }
    NR == 2 { print $column["cond_mpki"], $column["cond_misp"], $column["instructions"]; found = 1 }
    END { exit !found }' >"$cut.ref" || return 1
  [ "$(wc -w <"$cut.ref")" = 3 ] && cat "$cut.ref"
}

# Indirect-target MPKI and mispredictions of the reference run, from its ind_misp and
# instructions columns
reference_itp() {
  local base=$1 cut=$build/mpki/itp_$(basename "$1")
  [ -n "$runner" ] || return 1
  awk -v last="$mpki_records" '/^#/ || /^start/ { print; next }
    /^end/ { print; exit }
    { if (lines <= last) { print; lines++ } else { print "end", $1, 0; exit } }' \
    "$base.btr" >"$cut.btr" || return 1
  cp "$base.img" "$cut.img" || return 1
  "$runner" "$cut" | awk 'NR == 1 { for (i = 1; i <= NF; i++) column[$i] = i; next }
    NR == 2 && column["ind_misp"] && column["instructions"] {
      misp = $column["ind_misp"]; instructions = $column["instructions"]
      if (instructions > 0) { printf "%.4f %d %d\n", 1000 * misp / instructions, misp, instructions; found = 1 } }
    END { exit !found }' >"$cut.ref" || return 1
  [ "$(wc -w <"$cut.ref")" = 3 ] && cat "$cut.ref"
}

# A thread's indirect-target MPKI and mispredictions in the itp_mpki_ run of its program
itp_run_figures() {
  local program=$1 log=$logs/itp_mpki_$1.log
  [ "$log" -nt "$build/obj/Vtb_top" ] || return 1
  grep -m 1 "^itp_mpki t0 $program " "$log" | awk '{ print $4, $5 }'
}

itp_alone_mpki() {
  local args=$1 result="" tid program value
  for tid in 0 1 2 3; do
    program=$(echo "$args" | grep -o "+prog$tid=[^ ]*" | sed 's/.*\///')
    value=$(itp_run_figures "$program")
    [ -n "$value" ] || return 1
    result+=" +itp_alone$tid=${value% *} +itp_alone_misp$tid=${value#* }"
  done
  echo "$result"
}

# The single-thread MPKI of each four-thread program, from its mpki_ test
alone_mpki() {
  local args=$1 result="" tid program value log
  for tid in 0 1 2 3; do
    program=$(echo "$args" | grep -o "+prog$tid=[^ ]*" | sed 's/.*\///')
    log=$logs/mpki_$program.log
    [ "$log" -nt "$build/obj/Vtb_top" ] || return 1
    value=$(grep -m 1 "^mpki t0 $program " "$log" | awk '{print $4, $5}')
    [ -n "$value" ] || return 1
    result+=" +mpki_alone$tid=${value% *} +mpki_alone_misp$tid=${value#* }"
  done
  echo "$result"
}

# CPU seconds of each simulation, user plus system, for planning the CI time
TIMEFORMAT='%3U %3S'

run_test() {
  local name=$1 seed=$2 args=$3 log=$logs/$1.log status extra reason value mpki misp
  : >"$log"
  if [[ $args == *@reference* ]]; then
    if ! value=$(reference_mpki "$(echo "$args" | sed 's/.*+prog0=\([^ ]*\).*/\1/')"); then
      echo "FAIL reference run of the immediate-update model did not complete" >"$log"
      printf "FAIL %-22s seed %-3s %s\n" "$name" "$seed" "no reference MPKI" >"$logs/$name.result"
      return
    fi
    read -r mpki misp _ <<<"$value"
    args=${args/@reference/+mpki_ref0=$mpki +mpki_ref_misp0=$misp}
  fi
  if [[ $args == *@alone* ]]; then
    if ! value=$(alone_mpki "$args"); then
      echo "FAIL a single-thread MPKI run is missing" >"$log"
      printf "FAIL %-22s seed %-3s %s\n" "$name" "$seed" "single-thread MPKI missing" >"$logs/$name.result"
      return
    fi
    args=${args/@alone/$value}
  fi
  if [[ $args == *@itp_reference* ]]; then
    if ! value=$(reference_itp "$(echo "$args" | sed 's/.*+prog0=\([^ ]*\).*/\1/')"); then
      echo "FAIL the immediate-update reference run gave no indirect-target figures" >"$log"
      printf "FAIL %-22s seed %-3s %s\n" "$name" "$seed" "no reference indirect-target MPKI" >"$logs/$name.result"
      return
    fi
    read -r mpki misp _ <<<"$value"
    args=${args/@itp_reference/+itp_ref0=$mpki +itp_ref_misp0=$misp}
  fi
  if [[ $args == *@itp_alone* ]]; then
    if ! value=$(itp_alone_mpki "$args"); then
      echo "FAIL a single-thread indirect-target MPKI run is missing" >"$log"
      printf "FAIL %-22s seed %-3s %s\n" "$name" "$seed" "single-thread predictor MPKI missing" >"$logs/$name.result"
      return
    fi
    args=${args/@itp_alone/$value}
  fi
  if [[ $args == *@itp_enabled* ]]; then
    value=$(itp_run_figures "${name#itp_off_}")
    if [ -z "$value" ]; then
      echo "FAIL the run with the predictor enabled is missing" >"$log"
      printf "FAIL %-22s seed %-3s %s\n" "$name" "$seed" "predictor-enabled run missing" >"$logs/$name.result"
      return
    fi
    args=${args/@itp_enabled/+itp_enabled_misp0=${value#* }}
  fi
  # shellcheck disable=SC2086
  { time timed "$name" "$build/obj/Vtb_top" +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" \
    $args +verilator+coverage+file+"$logs/$name.dat" >>"$log" 2>&1; } 2>"$logs/$name.cpu"
  status=$?
  if [ $status -eq 0 ] && grep -q "^PASS " "$log"; then
    extra=$(grep -m 1 -E "^itp_target[1234] " "$log" ||
      grep -m 1 -E "^target[123] |^returns [^ ]+ executed=|fraction|^override2 |^write wait: longest" "$log")
    [[ $args == *measure_sweep_wait* ]] && extra=$(grep -m 1 "^sweep wait: longest" "$log")
    printf "PASS %-22s seed %-3s %s\n" "$name" "$seed" "$extra" >"$logs/$name.result"
  else
    reason=$(grep -m 1 -E "^FAIL |%Error|Assertion" "$log")
    [ $status -gt 128 ] && reason="killed by signal $((status - 128)), see $log"
    printf "FAIL %-22s seed %-3s %s\n" "$name" "$seed" "${reason:-exit status $status, see $log}" \
      >"$logs/$name.result"
  fi
}

# Target 2 over the whole suite: all mispredictions against all instructions of the mpki_ runs.
# It takes every trace in the folder, so a trace missing from mpki_traces fails it.
suite_mpki() {
  local trace name log result ours=(0 0) theirs=(0 0) line
  for trace in "$traces"/*.btr; do
    name=$(basename "$trace" .btr)
    log=$logs/mpki_$name.log
    [ "$log" -nt "$build/obj/Vtb_top" ] && [ -f "$build/mpki/$name.ref" ] || return 1
    line=$(grep -m 1 "^mpki t0 $name " "$log") || return 1
    read -r _ _ _ _ misp retired <<<"$line"
    read -r _ ref_misp ref_instructions <"$build/mpki/$name.ref"
    ours=($((ours[0] + misp)) $((ours[1] + retired)))
    theirs=($((theirs[0] + ref_misp)) $((theirs[1] + ref_instructions)))
  done
  awk -v m="${ours[0]}" -v i="${ours[1]}" -v rm="${theirs[0]}" -v ri="${theirs[1]}" 'BEGIN {
    mpki = 1000 * m / i; ref = 1000 * rm / ri
    printf "target2 suite mpki=%.4f reference=%.4f ratio=%.4f mispredictions=%d/%d\n", mpki, ref, mpki / ref, m, rm
    exit !(mpki <= 1.05 * ref) }'
}

# Known failures
# A listed test counts as a known failure only when its FAIL line matches the
# pattern listed with it. Any other failure of it fails the run, and so does a
# pass, so that the list is kept current.
known_list=$root/dv/tests/known_failures.txt
known_field() {
  [ -f "$known_list" ] && awk -F '\t' -v n="$1" -v f="$2" '!/^#/ && $1 == n { print $f; exit }' "$known_list"
}
known_failure() {
  local pattern
  pattern=$(known_field "$1" 2)
  [ -n "$pattern" ] && grep -q "^FAIL" "$logs/$1.result" 2>/dev/null && grep -q -E -e "$pattern" "$logs/$1.result"
}

# A mutant is judged by its first failure, so with STOP_AT_FAIL=1 no test starts
# after one that failed and is not a known failure
first_failure() {
  local name
  for name in "${launched[@]}"; do
    if grep -q "^FAIL" "$logs/$name.result" 2>/dev/null && ! known_failure "$name"; then
      echo "$name"
      return 0
    fi
  done
  return 1
}

# Selection
# grep exits 2, not 1, on a pattern it cannot read
valid_pattern() {
  echo | grep -q -E -e "$1" 2>/dev/null
  [ $? -ne 2 ]
}
if ! valid_pattern "$filter"; then
  echo "dv/run_tests.sh: '$filter' is not a valid grep -E pattern"
  echo "0 passed, 1 failed"
  exit 1
fi
selected=()
for entry in "${tests[@]}"; do
  echo "${entry%%|*}" | grep -q -E "$filter" && selected+=("$entry")
done
suite=0
echo mpki_suite | grep -q -E "$filter" && suite=1
names=()
for entry in "${selected[@]}"; do
  names+=("${entry%%|*}")
done
[ $suite = 1 ] && names+=(mpki_suite)
if [ ${#names[@]} -eq 0 ]; then
  echo "dv/run_tests.sh: no test name matches '$filter'"
  echo "0 passed, 1 failed"
  exit 1
fi

# Every line of the known-failure list must name a test, a valid pattern and a reason
all_names=" mpki_suite ${tests[*]%%|*} "
if [ -f "$known_list" ]; then
  while IFS=$'\t' read -r name pattern reason extra; do
    [[ -z $name || $name == \#* ]] && continue
    if [ -z "$pattern" ] || [ -z "$reason" ] || [ -n "$extra" ] || ! valid_pattern "$pattern" ||
        [[ $all_names != *" $name "* ]]; then
      echo "dv/run_tests.sh: bad line for '$name' in $known_list"
      echo "0 passed, 1 failed"
      exit 1
    fi
  done <"$known_list"
fi

# Run manifest
# Everything that the build or a verdict reads is hashed, so that make coverage can tell
# whether the data of a run still belongs to the tree.
sources_digest() {
  {
    verilator --version
    g++ --version | head -n 1
    find rtl dv/checkers dv/model dv/tb dv/tests dv/run_tests.sh -type f -print0 | LC_ALL=C sort -z |
      xargs -0 sha256sum
  } | sha256sum | cut -d ' ' -f 1
}
manifest_header() {
  echo "sources $digest"
  printf "test %s\n" "${names[@]}"
}
# A plain run is never merged, so it skips the digest
digest=
if [ $mode = manifest ] || [ "$coverage_on" = 1 ]; then
  digest=$(sources_digest)
fi
if [ $mode = manifest ]; then
  manifest_header
  exit 0
fi
mkdir -p "$logs" "$build/mpki"
rm -f "$build/manifest.txt"

# Build
# The BPU and the predictor share the common units, so the two file lists are merged
model_sources=$(ls dv/model/*.cc | grep -v -e hc_model_run.cc -e selftest.cc)
for list in rtl/hc_bpu.f rtl/hc_itp.f; do
  if [ ! -f "$list" ]; then
    echo "$list is missing"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
design=$build/design.f
cat rtl/hc_bpu.f rtl/hc_itp.f | awk 'NF && !seen[$0]++' >"$design"
checkers=()
if [ -f dv/checkers/hc_checkers.f ]; then
  checkers=(-f dv/checkers/hc_checkers.f)
fi
coverage=()
# A plain build passes TB_OPT after Verilator's own levels, so it covers all of the code
compile=(-CFLAGS "$opt -I$root/dv/model")
if [ "$coverage_on" = 1 ]; then
  coverage=(--coverage-line --coverage-toggle --coverage-user dv/tb/coverage.vlt)
  rm -f "$logs"/*.dat
  # The one-time code registers every coverage point in a few huge functions, which take
  # gcc many minutes at -O2, so it is compiled at -O0. TB_OPT sets the simulated code.
  compile=(-CFLAGS "-I$root/dv/model" -MAKEFLAGS "OPT_FAST=$opt OPT_GLOBAL=$opt OPT_SLOW=-O0")
fi
tb_extra=()
[ -n "${TB_EXTRA:-}" ] && read -r -a tb_extra <<<"$TB_EXTRA"
# TB_TIME=1 keeps /usr/bin/time -v figures beside the logs
timed() {
  local name=$1
  shift
  if [ "${TB_TIME:-0}" = 1 ]; then
    /usr/bin/time -v -o "$logs/$name.time" "$@"
  else
    "$@"
  fi
}
echo "building testbench in $build"
if ! timed build verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --timescale 1ns/1ps -j "$jobs" \
    --top-module tb_top -Mdir "$build/obj" -o Vtb_top "${coverage[@]}" "${compile[@]}" \
    -f "$design" "${checkers[@]}" dv/tb/hc_tb_pkg.sv dv/tb/tb_top.sv $model_sources "${tb_extra[@]}" \
    >"$logs/build.log" 2>&1; then
  grep -m 20 -E "%Error|error:" "$logs/build.log"
  echo "build failed, see $logs/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# The immediate-update reference run for the MPKI targets
vltstd=$(verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
runner=$build/hc_model_run
# One object per source, so that OBJCACHE (ccache) can serve them to every copy
runner_objects=()
runner_ok=1
mkdir -p "$build/runner"
: >"$build/runner.log"
for source in hc_rules hc_itp_rules hc_itp_model hc_model hc_trace hc_model_run; do
  # shellcheck disable=SC2086
  ${OBJCACHE:-} g++ -std=c++17 -O2 -Idv/model -I"$vltstd" -c -o "$build/runner/$source.o" "dv/model/$source.cc" \
    >>"$build/runner.log" 2>&1 || runner_ok=0
  runner_objects+=("$build/runner/$source.o")
done
if [ $runner_ok = 0 ] || ! g++ -o "$runner" "${runner_objects[@]}" >>"$build/runner.log" 2>&1; then
  echo "reference runner build failed, see $build/runner.log"
  runner=
fi

# Run, the four-thread MPKI tests after the single-thread ones they compare with
launched=()
stopped=""
for entry in "${selected[@]}"; do
  name=${entry%%|*}
  rm -f "$logs/$name.result" "$logs/$name.cpu"
done
for phase in first second; do
  for entry in "${selected[@]}"; do
    IFS='|' read -r name seed args <<<"$entry"
    second=0
    [[ $args == *@alone* || $args == *@itp_alone* || $args == *@itp_enabled* ]] && second=1
    [ $second = 1 ] && [ $phase = first ] && continue
    [ $second = 0 ] && [ $phase = second ] && continue
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    if [ "${STOP_AT_FAIL:-0}" = 1 ] && stopped=$(first_failure); then
      break 2
    fi
    launched+=("$name")
    run_test "$name" "$seed" "$args" &
  done
  wait
done
wait

if [ $suite = 1 ]; then
  rm -f "$logs/mpki_suite.result"
  selected+=("mpki_suite")
  if line=$(suite_mpki); then
    printf "PASS %-22s %s\n" mpki_suite "$line" >"$logs/mpki_suite.result"
  else
    printf "FAIL %-22s %s\n" mpki_suite "${line:-an mpki_ run of the suite is missing}" >"$logs/mpki_suite.result"
  fi
fi

passed=0
failed=0
known=0
not_run=0
for entry in "${selected[@]}"; do
  name=${entry%%|*}
  reason=$(known_field "$name" 3)
  if [ -n "$stopped" ] && [ ! -f "$logs/$name.result" ]; then
    printf "SKIP %-22s not run after %s failed\n" "$name" "$stopped"
    not_run=$((not_run + 1))
  elif [ -n "$reason" ] && known_failure "$name"; then
    sed 's/^FAIL/KNOWN/' "$logs/$name.result"
    printf "     %-22s known issue: %s\n" "$name" "$reason"
    known=$((known + 1))
  elif [ -n "$reason" ] && grep -q "^PASS" "$logs/$name.result" 2>/dev/null; then
    printf "FAIL %-22s passed, but is listed in %s\n" "$name" "${known_list#"$root"/}"
    failed=$((failed + 1))
  elif [ -f "$logs/$name.result" ] && grep -q "^PASS" "$logs/$name.result"; then
    cat "$logs/$name.result"
    passed=$((passed + 1))
  else
    if [ -f "$logs/$name.result" ]; then
      cat "$logs/$name.result"
    else
      printf "FAIL %-22s no result\n" "$name"
    fi
    [ -n "$reason" ] && printf "     %-22s listed as a known failure, but this is not the listed failure\n" "$name"
    failed=$((failed + 1))
  fi
done

# CPU time, the longest simulations first
for entry in "${selected[@]}"; do
  name=${entry%%|*}
  [ -f "$logs/$name.cpu" ] && awk -v n="$name" 'NF == 2 { printf "%9.1f %s\n", $1 + $2, n }' "$logs/$name.cpu"
done | sort -rn >"$build/cpu.txt"
awk '{ total += $1 } END { printf "simulation cpu %.0f s in %d tests", total, NR }' "$build/cpu.txt"
head -n 3 "$build/cpu.txt" | awk '{ printf ", %s %.0f s", $2, $1 } END { print "" }'

# The manifest is left out when a source changed while the tests ran
if [ -n "$digest" ] && [ "$(sources_digest)" = "$digest" ]; then
  {
    manifest_header
    echo "extra ${TB_EXTRA:-}"
    echo "stop_at_fail ${STOP_AT_FAIL:-0}"
    echo "totals $passed $failed $known $not_run"
  } >"$build/manifest.txt"
elif [ -n "$digest" ]; then
  echo "a source changed during the run, so $build/manifest.txt was not written"
fi

[ $not_run -gt 0 ] && echo "$not_run tests not run after the first failure"
echo "$passed passed, $failed failed, $known known failures"
[ $failed -eq 0 ]
