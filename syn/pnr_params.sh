#!/usr/bin/env bash
# Units that pnr.mk lays out with their own parameters, with their defines and overrides
set -euo pipefail

syn=$(cd "$(dirname "$0")" && pwd)
config=$syn/pnr.mk

fail() {
  echo "pnr_params: $*" >&2
  exit 1
}

[ -f "$config" ] || fail "$config not found"

# Units with a parameter block
# Every VERILOG_TOP_PARAMS line must sit in an ifeq block of one unit. One
# anywhere else prints '?', which fails below rather than drop a set.
units=$(awk '
  /^[ \t]*#/ { next }
  /^[ \t]*ifeq[ \t]*\(\$\(HC_UNIT\),[ \t]*[A-Za-z0-9_]+[ \t]*\)[ \t]*$/ {
    unit = $0
    sub(/^[^,]*,[ \t]*/, "", unit)
    sub(/[ \t]*\).*$/, "", unit)
    next
  }
  /^[ \t]*(ifeq|ifneq|ifdef|ifndef|else)([ \t(]|$)/ { unit = "?"; next }
  /^[ \t]*endif/ { unit = ""; next }
  /VERILOG_TOP_PARAMS/ { print (unit == "" ? "?" : unit) }
' "$config")

[ -n "$units" ] || fail "no VERILOG_TOP_PARAMS block found in $config"
if echo "$units" | grep -q -x '?'; then
  fail "a VERILOG_TOP_PARAMS line in $config is not inside an ifeq (\$(HC_UNIT),<unit>) block"
fi

# Values as the flow sees them
# make evaluates pnr.mk for each unit, so conditionals and appends count as
# they do in the layout. The caller's MAKEFLAGS and environment are dropped
# because they would leak into pnr.mk.
query() {
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u VERILOG_DEFINES -u VERILOG_TOP_PARAMS \
    make -s --no-print-directory -f "$config" HC_UNIT="$1" \
    --eval 'hc_print_params: ; @echo "$(strip $(VERILOG_DEFINES))|$(strip $(VERILOG_TOP_PARAMS))"' \
    hc_print_params
}

# One line per unit, such as 'hc_ras -DHC_ASAP7 -GPTR_W=2', and nothing
# unless every set is good
builds=()
for unit in $(echo "$units" | awk '!seen[$0]++'); do
  values=$(query "$unit") || fail "make could not read $config for $unit"
  defines=${values%%|*}
  params=${values#*|}

  args=()
  for define in $defines; do
    [[ $define =~ ^-D[A-Za-z_][A-Za-z0-9_]*(=[^[:space:]]*)?$ ]] ||
      fail "$unit: VERILOG_DEFINES entry '$define' is not of the form -DNAME"
    args+=("$define")
  done

  read -r -a words <<<"$params"
  [ ${#words[@]} -gt 0 ] || fail "$unit: VERILOG_TOP_PARAMS is empty"
  [ $((${#words[@]} % 2)) -eq 0 ] || fail "$unit: VERILOG_TOP_PARAMS '$params' is not name and value pairs"
  for ((index = 0; index < ${#words[@]}; index += 2)); do
    name=${words[index]}
    value=${words[index + 1]}
    [[ $name =~ ^[A-Za-z_][A-Za-z0-9_]*$ ]] || fail "$unit: '$name' is not a parameter name"
    [[ $value =~ ^[0-9]+$ ]] || fail "$unit: $name has the value '$value', not a decimal number"
    args+=("-G$name=$value")
  done

  builds+=("$unit ${args[*]}")
done
printf '%s\n' "${builds[@]}"
