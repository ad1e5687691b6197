#!/usr/bin/env bash
# Place and route every unit of Hogchoker-BPU and the indirect-target predictor with the OpenROAD flow
set -uo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
units=${HC_UNITS:-hc_arb hc_regs hc_ras hc_btb hc_tage hc_ghr hc_ftq hc_upd hc_itp_top}
summary=$repo/build/pnr/summary.txt

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: FLOW_HOME must point to the OpenROAD flow scripts" >&2
  exit 1
fi
export TMPDIR=/tmp

mkdir -p "$repo/build/pnr"
: >"$summary"
failed=0
source "$repo/syn/work_folder.sh"

# One unit after another, because the larger ones need most of the memory
for unit in $units; do
  work=$repo/build/pnr/$unit
  report=$work/report.txt
  flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/pnr.mk" HC_UNIT="$unit" WORK_HOME="$work")
  echo "pnr: $unit"

  # A stale report must never pass the check
  rm -f "$report"
  if flow_work "$work" "$repo/syn/pnr.mk" HC_UNIT="$unit" >"$work.log" 2>&1 &&
    "${flow[@]}" finish >>"$work.log" 2>&1 &&
    HC_PNR_REPORT=$report "${flow[@]}" run RUN_SCRIPT="$repo/syn/pnr_report.tcl" \
      RUN_LOG_NAME_STEM=pnr_report >>"$work.log" 2>&1; then
    result=$(python3 "$repo/syn/check_pnr.py" "$report" \
      "$work/reports/asap7/$unit/base/5_route_drc.rpt" 2>&1)
    status=$?
  else
    result="flow failed, see $work.log"
    status=1
  fi

  [ $status -eq 0 ] && verdict=PASS || verdict=FAIL
  [ $status -eq 0 ] || failed=$((failed + 1))
  printf "%s %-8s %s\n" "$verdict" "$unit" "$(echo "$result" | tr '\n' ' ')" |
    tee "$work.result" >>"$summary"
  cat "$work.result"
done

echo "pnr: $failed of $(echo $units | wc -w) units failed" | tee -a "$summary"
[ $failed -eq 0 ]
