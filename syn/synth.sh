#!/usr/bin/env bash
# Synthesize hc_bpu_top with the OpenROAD flow and time it at the slow corner
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
build=$repo/build/syn
report=$build/report.txt

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "synth: FLOW_HOME must point to the OpenROAD flow scripts" >&2
  exit 1
fi

# ABC hangs on a long TMPDIR when TERM is unset or dumb
export TMPDIR=/tmp

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$build")

source "$repo/syn/work_folder.sh"
flow_work "$build" "$repo/syn/config.mk"
"${flow[@]}" synth

# A stale report must never pass the check
rm -f "$report"
HC_SYN_REPORT=$report "${flow[@]}" run RUN_SCRIPT="$repo/syn/timing.tcl" RUN_LOG_NAME_STEM=timing

python3 "$repo/syn/check_report.py" "$report"
