# Work folders of the OpenROAD flow

# The flow's make rules follow only the RTL files and the clock period, so an
# edit of the configuration, the rest of the SDC, the file list or an include
# file would leave the old netlist or layout in place. Each work folder keeps
# a stamp of the settings it was built with and is cleared when the stamp
# differs or is missing.
# usage: flow_work FOLDER CONFIG [NAME=VALUE...]
flow_work() {
  local folder=$1 config=$2 stamp
  shift 2
  stamp=$(flow_stamp "$config" "$@") || return 1
  if [ -d "$folder" ] && [ "$(cat "$folder/config.stamp" 2>/dev/null)" != "$stamp" ]; then
    echo "clearing $folder, which was built with other settings or has no stamp"
    rm -rf -- "$folder"
  fi
  mkdir -p "$folder" && echo "$stamp" >"$folder/config.stamp"
}

flow_stamp() {
  local config=$1 listing contents files=()
  shift

  # The stamp covers every variable that the configuration files set, with the
  # NAME=VALUE arguments, and the top, SDC, file list and include files. Values
  # are taken unexpanded, so that only the branch of an ifeq that this run
  # takes counts, and the top, SDC and file list once more as make expands
  # them. Make's own variables hold the working folder and a temporary file
  # name, so they stay out.
  local rule='stamp: ; $(foreach name,$(sort $(filter-out .DEFAULT_GOAL CURDIR MAKEFILE_LIST MAKEFLAGS SHELL,$(.VARIABLES))),$(if $(filter file,$(origin $(name))),$(info $(name) = $(value $(name)))))$(info top $(DESIGN_NAME))$(info sdc $(SDC_FILE))$(info list $(HC_FILE_LIST))$(info files $(SDC_FILE) $(HC_FILE_LIST) $(wildcard $(addsuffix /*,$(VERILOG_INCLUDE_DIRS))))'
  listing=$(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -s --no-print-directory -f "$config" -f - "$@" stamp <<<"$rule") ||
    { echo "flow_work: make could not read $config" >&2; return 1; }

  local field
  for field in top sdc list; do
    if [ -z "$(sed -n "s/^$field //p" <<<"$listing")" ]; then
      echo "flow_work: $config names no $field" >&2
      return 1
    fi
  done
  read -r -a files <<<"$(sed -n 's/^files //p' <<<"$listing")"
  contents=$(cat -- "${files[@]}") || return 1

  # Flow and tools
  # An update of the flow scripts, the platform files or the tools must not
  # reuse a netlist or layout either. Sizes and times stand in for the
  # contents of the platform, whose libraries are large.
  local flow
  flow=$(
    set -e -o pipefail
    echo "$FLOW_HOME"
    yosys -V 2>&1
    openroad -version 2>&1
    find "$FLOW_HOME/Makefile" "$FLOW_HOME/scripts" "$FLOW_HOME/platforms/asap7" -type f \
      -printf '%P %s %T@\n' | sort
  ) || return 1
  printf '%s\n' "$@" "$listing" "$contents" "$flow" | sha256sum | cut -d ' ' -f 1
}
