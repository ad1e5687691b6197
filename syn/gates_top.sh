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
macros=$(grep -v '^+' "$repo/rtl/hc_bpu_macros.f" | sed "s|^|$repo/|" | paste -sd ' ')
mkdir -p "$work/logs"
rm -f "$work"/logs/*.time

# Netlist
source=${HC_NETLIST:-}
cells=yes
if [ "$source" = rtl ]; then
  cells=no
  source=$work/rtl_copy.v
  (cd "$repo" && verilator -E -P +define+HC_ASAP7 -f rtl/hc_bpu.f) >"$source"
elif [ -z "$source" ]; then
  for tool in yosys openroad; do
    command -v $tool >/dev/null || { echo "gates-top: $tool is not on PATH" >&2; exit 1; }
  done
  source "$repo/syn/work_folder.sh"
  flow_work "$repo/build/syn" "$repo/syn/config.mk"
  make -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$repo/build/syn" synth
  source=$repo/build/syn/results/asap7/hc_bpu_top/base/1_2_yosys.v
fi
if [ ! -s "$source" ]; then
  echo "gates-top: no netlist at $source" >&2
  exit 1
fi

# Cell functions
# Verilator's front end stalls on the platform's cell models at the size of
# the top level, so we simulate each cell as the function Yosys reads from the
# flow's WC Liberty files, and keep the RAM macros as instances of their
# models. The opt passes fold the tied set pin of every flop, so that all
# flops share one reset net and Verilator gets one asynchronous trigger.
if [ $cells = yes ]; then
  command -v yosys >/dev/null || { echo "gates-top: yosys is not on PATH" >&2; exit 1; }
  libs=$(make -s -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$repo/build/syn" \
    print-WC_NLDM_LIB_FILES | sed -n 's/^WC_NLDM_LIB_FILES: *//p')
  if [ -z "$libs" ]; then
    echo "gates-top: the flow names no WC Liberty files" >&2
    exit 1
  fi
  script=""
  for lib in $libs; do
    script+="read_liberty -ignore_miss_func $lib; "
  done
  for model in $macros; do
    script+="read_verilog -lib $model; "
  done
  # A hierarchical synthesis marks its modules keep_hierarchy, which flatten
  # would otherwise respect.
  script+="read_verilog $source; hierarchy -check -top hc_bpu_top; "
  script+="setattr -mod -unset keep_hierarchy; flatten; "
  script+="opt_expr; opt_merge; opt_dff; opt_clean -purge; stat; write_verilog -noattr $work/cell_functions.v"
  if ! /usr/bin/time -v -o "$work/logs/yosys.time" yosys -q -l "$work/cell_functions.log" -p "$script" >/dev/null; then
    echo "gates-top: Yosys could not convert $source, see $work/cell_functions.log" >&2
    exit 1
  fi
  source=$work/cell_functions.v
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
# the macro models, which the default build never instantiates.
extra="+define+HC_GATES_TOP --output-groups 64 $netlist $macros"
# gcc at -O2 spent over a quarter of an hour on single files of the netlist's
# huge functions, so the build compiles at -O0. By default Verilator merges
# its output into one file per build job, and 64 smaller pieces keep the
# memory of each compiler run down.
status=0
BUILD_DIR=$work JOBS=${JOBS:-2} TB_OPT=-O0 TB_TIME=1 TB_EXTRA="$extra" \
  bash "$repo/dv/run_tests.sh" "$tests" || status=1

# Figures
for figures in "$work"/logs/*.time; do
  awk -v name="$(basename "$figures" .time)" '
    /Elapsed \(wall clock\)/ { wall = $NF }
    /Maximum resident set size/ { rss = $NF }
    END { printf "%-14s wall %s, peak memory %.2f GB\n", name, wall, rss / 1048576 }' "$figures"
done
exit $status
