#!/usr/bin/env bash
# Synthesize hc_bpu_top and hc_itp_top with the OpenROAD flow and time them at the slow corner
set -uo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
tops=${*:-hc_itp_top hc_bpu_top}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "synth: FLOW_HOME must point to the OpenROAD flow scripts" >&2
  exit 1
fi

# ABC hangs on a long TMPDIR when TERM is unset or dumb
export TMPDIR=/tmp

source "$repo/syn/work_folder.sh"
failed=0

for top in $tops; do
  case $top in
    hc_bpu_top) config=config.mk work=syn timing=timing.tcl ;;
    hc_itp_top) config=itp.mk work=syn_itp timing=itp_timing.tcl ;;
    *)
      echo "synth: no configuration for $top" >&2
      failed=$((failed + 1))
      continue
      ;;
  esac
  build=$repo/build/$work
  report=$build/report.txt
  flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/$config" WORK_HOME="$build")
  echo "synth: $top in $build"
  start=$(date +%s)

  # A stale report must never pass the check
  if flow_work "$build" "$repo/syn/$config" && "${flow[@]}" synth &&
    rm -f "$report" &&
    HC_SYN_REPORT=$report "${flow[@]}" run RUN_SCRIPT="$repo/syn/$timing" RUN_LOG_NAME_STEM=timing &&
    python3 "$repo/syn/check_report.py" "$report" "$top"; then
    echo "synth: $top passed in $(($(date +%s) - start)) s"
  else
    echo "synth: $top FAILED after $(($(date +%s) - start)) s" >&2
    failed=$((failed + 1))
  fi
done

[ $failed -eq 0 ]
