# ============================================================================
# signoff.tcl : corner slacks and routing counts after the final step
# ============================================================================

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set paths  $::env(REPORTS_DIR)/6_signoff_paths.rpt
close [open $paths w]

# Worst slack by corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack] 0]
    if { $path eq "" } {
      puts $report [format "%-8s %-4s %10s" $check $corner none]
    } else {
      puts $report [format "%-8s %-4s %10s" $check $corner [sta::format_time [$path slack] 1]]
    }
    report_checks -path_delay $delay -corner $corner -format end -group_path_count 5 >> $paths
    report_checks -path_delay $delay -corner $corner -digits 1 >> $paths
  }
}

# Nets without wires
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report [format "%-8s %-4s %10d" unrouted all $unrouted]

# Logic cells and their area
set physical [find_physical_only_masters]
set cells    0
set area     0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master getName] in $physical } {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $report [format "%-8s %-4s %10d" cells all $cells]
puts $report [format "%-8s %-4s %10.1f" area all $area]

close $report
