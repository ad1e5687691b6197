#!/usr/bin/env bash
# Top-level tests with the synthesized netlists beside the RTL, in Verilator
# HC_GATES picks the netlists, "bpu", "itp" or both (the default). HC_NETLIST and HC_ITP_NETLIST
# name an existing netlist of the BPU and the predictor, or "rtl" for a renamed copy of the RTL,
# and BUILD_DIR overrides build/gates_top.
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
work=${BUILD_DIR:-$repo/build/gates_top}
gates=${HC_GATES:-bpu itp}

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7" ]; then
  echo "gates-top: FLOW_HOME must point to the OpenROAD flow scripts" >&2
  exit 1
fi
export TMPDIR=/tmp
macros=$(grep -v '^+' "$repo/rtl/hc_bpu_macros.f" | sed "s|^|$repo/|" | paste -sd ' ')
mkdir -p "$work/logs"
rm -f "$work"/logs/*.time

# Netlist of one top
# usage: netlist_copy TOP CONFIG WORK FILELIST SOURCE SUFFIX
# Writes $work/TOP_netlist.v, in which TOP becomes TOP_netlist and every other
# module gets SUFFIX, so that it cannot meet an RTL module or a module of the
# other netlist of the same name.
netlist_copy() {
  local top=$1 config=$2 flow_dir=$repo/build/$3 list=$4 source=$5 suffix=$6
  local cells=yes copy=$work/$top
  if [ "$source" = rtl ]; then
    cells=no
    source=$copy.rtl_copy.v
    (cd "$repo" && verilator -E -P +define+HC_ASAP7 -f "$list") >"$source"
  elif [ -z "$source" ]; then
    for tool in yosys openroad; do
      command -v $tool >/dev/null || { echo "gates-top: $tool is not on PATH" >&2; return 1; }
    done
    source "$repo/syn/work_folder.sh"
    flow_work "$flow_dir" "$repo/syn/$config"
    make -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/$config" WORK_HOME="$flow_dir" synth
    source=$flow_dir/results/asap7/$top/base/1_2_yosys.v
  fi
  if [ ! -s "$source" ]; then
    echo "gates-top: no netlist at $source" >&2
    return 1
  fi

  # Cell functions
  # Verilator's front end stalls on the platform's cell models at the size of
  # the top level, so we simulate each cell as the function Yosys reads from
  # the flow's WC Liberty files, and keep the RAM macros as instances of their
  # models. The opt passes fold the tied set pin of every flop, so that all
  # flops share one reset net and Verilator gets one asynchronous trigger.
  if [ $cells = yes ]; then
    command -v yosys >/dev/null || { echo "gates-top: yosys is not on PATH" >&2; return 1; }
    local libs script="" lib model
    libs=$(make -s -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/$config" WORK_HOME="$flow_dir" \
      print-WC_NLDM_LIB_FILES | sed -n 's/^WC_NLDM_LIB_FILES: *//p')
    if [ -z "$libs" ]; then
      echo "gates-top: the flow names no WC Liberty files" >&2
      return 1
    fi
    for lib in $libs; do
      script+="read_liberty -ignore_miss_func $lib; "
    done
    for model in $macros; do
      script+="read_verilog -lib $model; "
    done
    # A hierarchical synthesis marks its modules keep_hierarchy, which flatten
    # would otherwise respect.
    script+="read_verilog $source; hierarchy -check -top $top; "
    script+="setattr -mod -unset keep_hierarchy; flatten; "
    script+="opt_expr; opt_merge; opt_dff; opt_clean -purge; stat; write_verilog -noattr $copy.cell_functions.v"
    if ! /usr/bin/time -v -o "$work/logs/yosys_$top.time" \
        yosys -q -l "$copy.cell_functions.log" -p "$script" >/dev/null; then
      echo "gates-top: Yosys could not convert $source, see $copy.cell_functions.log" >&2
      return 1
    fi
    source=$copy.cell_functions.v
  fi

  local modules
  modules=$(grep -oE '^\s*module\s+[A-Za-z_][A-Za-z0-9_$]*' "$source" | awk '{print $2}' | sort -u)
  if ! grep -qx "$top" <<<"$modules"; then
    echo "gates-top: $source has no module $top" >&2
    return 1
  fi
  RENAME=$(awk -v top="$top" -v suffix="$suffix" \
    '{ print $1, ($1 == top ? $1 "_netlist" : $1 suffix) }' <<<"$modules") \
    perl -pe 'BEGIN { %map = split /\s+/, $ENV{RENAME}; $re = join "|", map { quotemeta } keys %map }
              s/\b($re)\b/$map{$1}/g' "$source" >"${copy}_netlist.v"
  echo "gates-top: $source, $(wc -l <<<"$modules") modules renamed"
}

# Netlists and tests
# Each netlist gets the inputs of its RTL instance, so a difference points at
# one netlist. The BPU runs four_thread_c and a reset in mid-traffic, and the
# predictor the indirect-branch workloads on four threads and its own reset
# test.
defines=""
netlists=""
tests=()
for name in $gates; do
  case $name in
    bpu)
      netlist_copy hc_bpu_top config.mk syn rtl/hc_bpu.f "${HC_NETLIST:-}" _netlist
      defines+=" +define+HC_GATES_BPU"
      netlists+=" $work/hc_bpu_top_netlist.v"
      tests+=(four_thread_c reset_traffic)
      ;;
    itp)
      netlist_copy hc_itp_top itp.mk syn_itp rtl/hc_itp.f "${HC_ITP_NETLIST:-}" _itp_netlist
      defines+=" +define+HC_GATES_ITP"
      netlists+=" $work/hc_itp_top_netlist.v"
      tests+=(itp_four_a itp_reset_traffic)
      ;;
    *)
      echo "gates-top: HC_GATES takes bpu and itp, not $name" >&2
      exit 1
      ;;
  esac
done
if [ -z "$netlists" ]; then
  echo "gates-top: HC_GATES names no netlist" >&2
  exit 1
fi
pattern="^($(IFS='|'; echo "${tests[*]}"))\$"

# Build and run
# The RTL instances are the default behavioral build. Only the netlists use
# the macro models, which the default build never instantiates.
extra="+define+HC_GATES_TOP$defines --output-groups 64$netlists $macros"
# gcc at -O2 spent over a quarter of an hour on single files of the netlist's
# huge functions, so the build compiles at -O0. By default Verilator merges
# its output into one file per build job, and 64 smaller pieces keep the
# memory of each compiler run down.
status=0
BUILD_DIR=$work JOBS=${JOBS:-2} TB_OPT=-O0 TB_TIME=1 TB_EXTRA="$extra" \
  bash "$repo/dv/run_tests.sh" "$pattern" || status=1

# Figures
for figures in "$work"/logs/*.time; do
  awk -v name="$(basename "$figures" .time)" '
    /Elapsed \(wall clock\)/ { wall = $NF }
    /Maximum resident set size/ { rss = $NF }
    END { printf "%-22s wall %s, peak memory %.2f GB\n", name, wall, rss / 1048576 }' "$figures"
done
exit $status
