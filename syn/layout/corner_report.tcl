# Layout figures by corner

set report_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
set report [open $report_file w]

# Write setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $report [format "slack %s %s worst %.2f total %.2f" $corner $check $worst $total]
  }
}

# Count cells and their area
set block [ord::get_db_block]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] == "CORE_WELLTAP" } {
    continue
  }
  incr cells
  set area [expr { $area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]] }]
}
puts $report [format "cells %d" $cells]
puts $report [format "area %.1f" $area]

# Count signal nets that join two or more pins and carry no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report [format "unrouted %d" $unrouted]

close $report
puts "corner report written to $report_file"
