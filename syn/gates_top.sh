#!/usr/bin/env bash
# Top-level tests with the synthesized netlist beside the RTL, in Verilator
# HC_NETLIST names an existing netlist, or "rtl" for a renamed copy of the RTL, and BUILD_DIR
# overrides build/gates_top.
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
work=${BUILD_DIR:-$repo/build/gates_top}
tests='^(four_thread_c|reset_traffic)$'

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7" ]; then
  echo "gates-top: FLOW_HOME must point to the OpenROAD flow scripts" >&2
  exit 1
fi
export TMPDIR=/tmp
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$work"

# Netlist
source=${HC_NETLIST:-}
if [ "$source" = rtl ]; then
  source=$work/rtl_copy.v
  (cd "$repo" && verilator -E -P +define+HC_ASAP7 -f rtl/hc_bpu.f) >"$source"
elif [ -z "$source" ]; then
  for tool in yosys openroad; do
    command -v $tool >/dev/null || { echo "gates-top: $tool is not on PATH" >&2; exit 1; }
  done
  make -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$repo/build/syn" synth
  source=$repo/build/syn/results/asap7/hc_bpu_top/base/1_2_yosys.v
fi
if [ ! -s "$source" ]; then
  echo "gates-top: no netlist at $source" >&2
  exit 1
fi

# Every module of the netlist gets a suffix, so that it cannot meet an RTL
# module of the same name. The testbench instantiates hc_bpu_top_netlist.
netlist=$work/netlist.v
modules=$(grep -oE '^\s*module\s+[A-Za-z_][A-Za-z0-9_$]*' "$source" | awk '{print $2}' | sort -u)
if ! grep -qx hc_bpu_top <<<"$modules"; then
  echo "gates-top: $source has no module hc_bpu_top" >&2
  exit 1
fi
pattern=$(paste -sd '|' <<<"$modules")
perl -pe "s/\\b($pattern)\\b/\${1}_netlist/g" "$source" >"$netlist"
echo "gates-top: $source, $(wc -l <<<"$modules") modules renamed"

# Build and run
# The RTL instance is the default behavioral build. Only the netlist uses
# the cell and macro models, which the default build never instantiates.
macros=$(grep -v '^+' "$repo/rtl/hc_bpu_macros.f" | sed "s|^|$repo/|" | paste -sd ' ')
extra="+define+HC_GATES_TOP -Wno-SPECIFYIGN --output-groups 64 $netlist $macros $(echo "$cells"/*RVT*.v) $cells/empty.v"
# Verilator's default -Os is slow on the very large functions that a netlist
# becomes, so the build compiles at -O1 and the one-time code at -O0. By
# default Verilator merges its output into one file per build job, and 64
# smaller pieces keep the memory of each compiler run down.
rm -f "$work"/logs/*.time
status=0
MAKEFLAGS="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" BUILD_DIR=$work JOBS=2 TB_TIME=1 TB_EXTRA="$extra" \
  bash "$repo/dv/run_tests.sh" "$tests" || status=1

# Figures
for figures in "$work"/logs/*.time; do
  awk -v name="$(basename "$figures" .time)" '
    /Elapsed \(wall clock\)/ { wall = $NF }
    /Maximum resident set size/ { rss = $NF }
    END { printf "%-14s wall %s, peak memory %.2f GB\n", name, wall, rss / 1048576 }' "$figures"
done
exit $status
