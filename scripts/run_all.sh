#!/usr/bin/env bash
# Runs test scripts side by side and closes with the summed pass and fail counts
# Usage: run_all.sh JOBS SCRIPT[:ARGS]...
set -u
jobs=$1
shift
logs=build/test
mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.status

# Launch
index=0
for entry in "$@"; do
  script=${entry%%:*}
  args=""
  [ "$script" != "$entry" ] && args=${entry#*:}
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  # shellcheck disable=SC2086
  (bash "$script" $args >"$logs/$index.log" 2>&1; echo $? >"$logs/$index.status") &
  index=$((index + 1))
done
wait

# Totals
# A script that printed no count line counts as one test, and one that exited
# non-zero or left no status counts as failed whatever it printed.
total_passed=0
total_failed=0
total_known=0
index=0
for entry in "$@"; do
  echo "== ${entry/:/ }"
  tail -n 40 "$logs/$index.log"
  grep -E '^KNOWN |known issue:' "$logs/$index.log" | grep -v -x -F -f <(tail -n 40 "$logs/$index.log")
  known=$(grep -o -E '[0-9]+ known failures' "$logs/$index.log" | tail -n 1 | cut -d' ' -f1)
  total_known=$((total_known + ${known:-0}))
  status=$(cat "$logs/$index.status" 2>/dev/null || echo missing)
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$logs/$index.log" | tail -n 1)
  passed=1
  failed=0
  [ -n "$line" ] && read -r passed _ failed _ <<<"$line"
  [ "$status" != 0 ] && [ -z "$line" ] && passed=0
  [ "$status" != 0 ] && [ "$failed" -eq 0 ] && failed=1
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
  index=$((index + 1))
done

echo "$total_passed passed, $total_failed failed, $total_known known failures" | tee build/test_totals.txt
[ "$total_failed" -eq 0 ]
