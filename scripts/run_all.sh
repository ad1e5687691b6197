#!/usr/bin/env bash
# Runs each test script in turn and closes with the summed pass and fail counts
set -u

total_passed=0
total_failed=0
for entry in "$@"; do
  script=${entry%%:*}
  args=""
  [ "$script" != "$entry" ] && args=${entry#*:}
  echo "== $script $args"
  # shellcheck disable=SC2086
  output=$(bash "$script" $args 2>&1)
  status=$?
  echo "$output" | tail -n 40
  line=$(echo "$output" | grep -E '^[0-9]+ passed, [0-9]+ failed' | tail -n 1)
  if [ -n "$line" ]; then
    passed=$(echo "$line" | awk '{print $1}')
    failed=$(echo "$line" | awk '{print $3}')
  elif [ $status -eq 0 ]; then
    passed=1
    failed=0
  else
    passed=0
    failed=1
  fi
  if [ $status -ne 0 ] && [ "$failed" -eq 0 ]; then
    failed=1
  fi
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
done

mkdir -p build
echo "$total_passed passed, $total_failed failed" | tee build/test_totals.txt
[ "$total_failed" -eq 0 ]
