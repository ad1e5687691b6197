# Routed unit: cells, area, routing and timing at every corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report_file $::env(HC_PNR_REPORT)
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Parasitics of the routed wires
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Cells and area
# Fillers, tap cells and decaps are left out, so the count is the logic.
set standard_cells 0
set standard_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif { [$master getType] eq "CORE" && ![regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]] } {
    incr standard_cells
    set standard_area [expr {$standard_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# Routing
# A signal net with two or more pins and no wire is unrouted.
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted_nets
  }
}

# Summary
set report [open $report_file w]
puts $report "Hogchoker-BPU place and route, $::env(DESIGN_NAME) on $::env(PLATFORM)"
puts $report "Routed design with extracted parasitics, propagated clock."
puts $report "Times in ps, areas in um2.\n"
puts $report "\[cells\]"
puts $report "standard_cells $standard_cells"
puts $report "macros $macros\n"
puts $report "\[area\]"
puts $report [format "standard_cell_um2 %.1f" $standard_area]
puts $report [format "macro_um2 %.1f" $macro_area]
puts $report [format "core_um2 %.1f" $core_area]
puts $report [format "utilization %.3f" [expr {($standard_area + $macro_area) / $core_area}]]
puts $report "\n\[routing\]"
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted_nets"
puts $report "design_is_routed [expr {[design_is_routed] ? 1 : 0}]"
foreach corner $::env(CORNERS) {
  puts $report "\n\[corner.$corner\]"
  foreach {name delay} {setup max hold min} {
    puts $report [format "${name}_worst_slack_ps %.1f" [sta::worst_slack -corner $corner -$delay]]
    puts $report [format "${name}_total_negative_slack_ps %.1f" \
      [sta::total_negative_slack -corner $corner -$delay]]
  }
}
close $report

# Worst paths
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set report [open $report_file a]
    puts $report "\n\[path.$corner.$delay\]"
    close $report
    report_checks -corner $corner -path_delay $delay -fields {fanout slew net} -digits 1 \
      >> $report_file
  }
}
