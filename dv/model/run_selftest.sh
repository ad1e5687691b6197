#!/usr/bin/env bash
# Builds the reference model, its self-test and the trace runner, and runs them: run_selftest.sh [build folder]
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
src=$root/dv/model
build=${1:-$root/build/model}
mkdir -p "$build"

# Verilator ships the DPI header that hc_model_dpi.h includes
vltstd=$(verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
if [ ! -f "$vltstd/svdpi.h" ]; then
  echo "svdpi.h not found under $vltstd"
  echo "0 passed, 1 failed"
  exit 1
fi

flags="-std=c++17 -O2 -Wall -Wextra -I$src -I$vltstd"
model="$src/hc_rules.cc $src/hc_itp_rules.cc $src/hc_itp_model.cc $src/hc_model.cc $src/hc_trace.cc"
if ! g++ $flags -o "$build/selftest" $model "$src/hc_model_dpi.cc" "$src/selftest.cc" ||
   ! g++ $flags -o "$build/hc_model_run" "$src/hc_rules.cc" "$src/hc_itp_rules.cc" "$src/hc_trace.cc" "$src/hc_model_run.cc"; then
  echo "build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

output=$("$build/selftest" "$build")
status=$?
echo "$output" | sed '$d'
summary=$(echo "$output" | tail -n 1)
passed=$(echo "$summary" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$/\1/p')
failed=$(echo "$summary" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$/\2/p')
if [ -z "$passed" ] || [ -z "$failed" ]; then
  echo "selftest did not finish: $summary"
  passed=0
  failed=1
elif [ "$status" -ne 0 ] && [ "$failed" -eq 0 ]; then
  failed=1
fi

# The runner on the traces the self-test wrote: 2 mispredictions in 10 instructions for
# the loop, and 3 conditional and 3 return mispredictions in 91 instructions for the calls.
# The tags of both programs keep bit 11 from the PC, so no tagged entry hits before training.
# The far indirect call mispredicts 3 of 6 times with the indirect-target predictor and
# every time without it.
runner=$("$build/hc_model_run" "$build/tiny_loop" "$build/tiny_calls" "$build/tiny_indirect" 2>&1)
if echo "$runner" | awk '
    $1 == "tiny_loop" && $2 == 10 && $3 == 4 && $5 == 2 && $6 == "200.000" && $7 == 0 && $8 == 0 { loop = 1 }
    $1 == "tiny_calls" && $2 == 91 && $3 == 21 && $5 == 3 && $7 == 24 && $8 == 3 { calls = 1 }
    $0 == "mpki tiny_loop 4 2 10 200.000" { loop_line = 1 }
    $0 == "mpki tiny_calls 21 3 91 32.967" { calls_line = 1 }
    $0 == "itp tiny_calls 0 0 0 91 0.000 0.000" { calls_itp = 1 }
    $0 == "itp tiny_indirect 6 3 6 19 157.895 315.789" { indirect_itp = 1 }
    END { exit !(loop && calls && loop_line && calls_line && calls_itp && indirect_itp) }'; then
  echo "runner               pass"
  passed=$((passed + 1))
else
  echo "runner               FAIL"
  echo "$runner"
  failed=$((failed + 1))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
