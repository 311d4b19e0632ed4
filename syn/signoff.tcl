# SIGN-OFF FIGURES
# Runs after the final report of the flow, with the extracted parasitics loaded, and writes the
# figures that make pnr-report checks. A figure that cannot be taken is written as "none".
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]

set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getName] in $physical_only } {
    continue
  }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]

# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in { POWER GROUND } } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $report "cells $cells"
puts $report [format "area_um2 %.1f" $area]
puts $report [format "utilization_pct %.1f" [expr { 100.0 * $area / $core_area }]]
puts $report "unrouted $unrouted"
# Each corner is timed with the clock insertion of its own tree at the ports. The flow does not
# pass SDC_FILE to this step, and the SDC sits beside this script in the run's copy of syn/.
set sdc [file join [file dirname [file normalize [info script]]] constraint.sdc]
foreach corner $::env(CORNERS) {
  set ::mtr_signoff_corner $corner
  source $sdc
  puts $report "insertion_$corner $launch_early $launch_late"
  foreach { check delay } { setup max hold min } {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack] 0]
    if { $path eq "" } {
      set slack none
    } else {
      set slack [sta::format_time [$path slack] 1]
    }
    puts $report "${check}_$corner $slack"
  }
}
close $report
