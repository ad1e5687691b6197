#!/usr/bin/env bash
# Gate-level test of the synthesized hc_bpu_top in Icarus
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
build=$repo/build/syn
log=$repo/build/gates/sim.log

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "gates: FLOW_HOME must point to the OpenROAD flow scripts" >&2
  exit 1
fi
export TMPDIR=/tmp

# Netlist
# The netlist is the one make synth times, and the flow only rebuilds it when
# a source or setting changed. HC_NETLIST names a netlist that was synthesized
# elsewhere from the same RTL and skips the flow.
if [ -n "${HC_NETLIST:-}" ]; then
  netlist=$HC_NETLIST
  if [ ! -s "$netlist" ]; then
    echo "gates: netlist $netlist not found" >&2
    exit 1
  fi
else
  source "$repo/syn/work_folder.sh"
  flow_work "$build" "$repo/syn/config.mk"
  make -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$build" synth
  netlist=$build/results/asap7/hc_bpu_top/base/1_2_yosys.v
fi
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
macros=$(grep -v '^+' "$repo/rtl/hc_bpu_macros.f" | sed "s|^|$repo/|")

# Simulation
# SYNTHESIS drops the power-up fill of the macro models, so the RAMs start
# unknown like every flop. The cell models' edge-sensitive ifnone paths are
# timing only, and Icarus skips them with a warning.
mkdir -p "$(dirname "$log")"
rm -f "$log"
# shellcheck disable=SC2086
iverilog -g2005 -DSYNTHESIS -s tb_gates -o "$repo/build/gates/tb_gates.vvp" \
  "$repo/dv/gates/tb_gates.v" "$netlist" $macros "$cells"/*RVT*.v "$cells/empty.v" \
  2> >(grep -v "sorry: ifnone with an edge-sensitive path" >&2)
start=$(date +%s)
timeout 3600 vvp -n "$repo/build/gates/tb_gates.vvp" | tee "$log"
echo "gates: simulation took $(($(date +%s) - start)) s" | tee -a "$log"

if grep -q "^FAIL" "$log" || ! grep -q "^PASS" "$log"; then
  echo "gates: gate-level test failed, see $log" >&2
  exit 1
fi
