#!/usr/bin/env bash
# Gate-level tests of the synthesized hc_itp_top and hc_bpu_top in Icarus
set -uo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
tops=${*:-hc_itp_top hc_bpu_top}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "gates: FLOW_HOME must point to the OpenROAD flow scripts" >&2
  exit 1
fi
export TMPDIR=/tmp

source "$repo/syn/work_folder.sh"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
macros=$(grep -v '^+' "$repo/rtl/hc_bpu_macros.f" | sed "s|^|$repo/|")
mkdir -p "$repo/build/gates"
failed=0

# usage: gates_top TOP CONFIG WORK NETLIST TESTBENCH LOG
gates_top() {
  local top=$1 config=$2 work=$3 netlist=$4 bench=$5 log=$6 start status
  local build=$repo/build/$work
  local image=$repo/build/gates/$bench.vvp
  rm -f "$log"

  # Netlist
  # The netlist is the one make synth times, and the flow only rebuilds it
  # when a source or setting changed. A netlist named in the environment was
  # synthesized elsewhere from the same RTL and skips the flow.
  if [ -n "$netlist" ]; then
    if [ ! -s "$netlist" ]; then
      echo "gates: netlist $netlist not found" >&2
      return 1
    fi
  else
    flow_work "$build" "$repo/syn/$config" || return 1
    make -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/$config" WORK_HOME="$build" synth || return 1
    netlist=$build/results/asap7/$top/base/1_2_yosys.v
    if [ ! -s "$netlist" ]; then
      echo "gates: the flow left no netlist at $netlist" >&2
      return 1
    fi
  fi

  # Simulation
  # SYNTHESIS drops the power-up fill of the macro models, so the RAMs start
  # unknown like every flop. The cell models' edge-sensitive ifnone paths are
  # timing only, and Icarus skips them with a warning.
  # shellcheck disable=SC2086
  iverilog -g2005 -DSYNTHESIS -s "$bench" -o "$image" \
    "$repo/dv/gates/$bench.v" "$netlist" $macros "$cells"/*RVT*.v "$cells/empty.v" \
    2> >(grep -v "sorry: ifnone with an edge-sensitive path" >&2) || return 1
  start=$(date +%s)
  timeout 3600 vvp -n "$image" | tee "$log"
  status=$?
  echo "gates: $top simulation took $(($(date +%s) - start)) s" | tee -a "$log"

  if [ $status -ne 0 ] || grep -q "^FAIL" "$log" || ! grep -q "^PASS" "$log"; then
    echo "gates: gate-level test of $top failed, see $log" >&2
    return 1
  fi
}

# HC_ITP_NETLIST and HC_NETLIST name the netlists of the predictor and the
# BPU. Each top is tested even when the one before it failed.
for top in $tops; do
  start=$(date +%s)
  case $top in
    hc_itp_top)
      gates_top hc_itp_top itp.mk syn_itp "${HC_ITP_NETLIST:-}" tb_gates_itp \
        "$repo/build/gates/itp_sim.log"
      ;;
    hc_bpu_top)
      gates_top hc_bpu_top config.mk syn "${HC_NETLIST:-}" tb_gates "$repo/build/gates/sim.log"
      ;;
    *)
      echo "gates: no gate-level test for $top" >&2
      false
      ;;
  esac
  if [ $? -eq 0 ]; then
    echo "gates: $top passed in $(($(date +%s) - start)) s"
  else
    echo "gates: $top FAILED after $(($(date +%s) - start)) s" >&2
    failed=$((failed + 1))
  fi
done

[ $failed -eq 0 ]
