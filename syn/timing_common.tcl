# Summary and path groups of a synthesized netlist at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set corner WC
set report_file $::env(HC_SYN_REPORT)
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Cells, macros and area
set standard_cells 0
set standard_area 0.0
set macro_area 0.0
array set macro_count {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if { [$master isBlock] } {
    incr macro_count([$master getName])
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr standard_cells
    set standard_area [expr {$standard_area + $area}]
  }
}
set macros 0
foreach name [array names macro_count] {
  incr macros $macro_count($name)
}

# Early buffering
# Yosys leaves the reset and the shared RAM address, data and mask nets
# unbuffered, and some of them drive over 800 macro pins. We buffer them by
# gain, as placement would, before timing anything. This step fixes slew and
# capacitance only and never works on slack.
set_dont_use $::env(DONT_USE_CELLS)
set buffers_before [llength [get_cells -filter "ref_name =~ BUF*" *]]
repair_design -pre_placement
set buffers_added [expr {[llength [get_cells -filter "ref_name =~ BUF*" *]] - $buffers_before}]

# Summary
set report [open $report_file w]
puts $report "Hogchoker-BPU synthesis, $::env(DESIGN_NAME) on $::env(PLATFORM), corner $corner"
puts $report "Ideal clock and ideal wires, after gain buffering of the synthesized netlist."
puts $report "Times in ps, areas in um2.\n"
puts $report "\[cells\]"
puts $report "standard_cells $standard_cells"
puts $report "macros $macros"
puts $report "instances [expr {$standard_cells + $macros}]"
puts $report "buffers_added $buffers_added\n"
puts $report "\[macros\]"
foreach name [lsort [array names macro_count]] {
  puts $report "$name $macro_count($name)"
}
puts $report "\n\[area\]"
puts $report [format "standard_cell_um2 %.1f" $standard_area]
puts $report [format "macro_um2 %.1f" $macro_area]
puts $report [format "total_um2 %.1f" [expr {$standard_area + $macro_area}]]
puts $report "\n\[setup\]"
puts $report [format "worst_slack_ps %.1f" [sta::worst_slack -corner $corner -max]]
puts $report [format "total_negative_slack_ps %.1f" \
  [sta::total_negative_slack -corner $corner -max]]
close $report

# Path groups
# The groups look at clk data checks only. Recovery checks on the reset pins
# are in the summary above, but before placement they say little.
# Every pattern must match, because an empty -from or -to list would quietly
# widen report_checks to the whole design.
# A flat netlist names cells u_btb.g_way[0].u_ram..., and a hierarchical
# one u_btb/g_way[0].u_ram/..., so a dot in a pattern matches either.
proc matching { command args } {
  set objects {}
  foreach pattern $args {
    set found [$command -quiet [string map {. ?} $pattern]]
    if { [llength $found] == 0 } {
      error "$command $pattern matches nothing"
    }
    lappend objects {*}$found
  }
  return $objects
}

# The worst group is left unbounded on purpose, so the report always shows
# the worst clk path of the design even where no named group covers it.
proc report_groups { groups } {
  global corner report_file
  foreach {name path_args} [list worst {} {*}$groups] {
    set report [open $report_file a]
    puts $report "\n\[path.$name\]"
    close $report
    report_checks -corner $corner -path_delay max -path_group clk \
      -fields {fanout slew net} -digits 1 {*}$path_args >> $report_file
  }
}
