# Figures of the finished layout

set report_path $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_path w]

# Write setup and hold of each corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts $report "## $check $corner"
    puts $report [format "wns %.2f" [worst_negative_slack $side -corner $corner]]
    puts $report [format "tns %.2f" [total_negative_slack $side -corner $corner]]
    puts $report [format "worst_slack %.2f" [worst_slack $side -corner $corner]]
  }
}

# Sum the cell area and the core
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    continue
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $report "## area"
puts $report [format "cell_area %.1f" $cell_area]
puts $report [format "core_area %.1f" $core_area]
puts $report [format "utilization %.4f" [expr {$cell_area / $core_area}]]

# Count signal nets that join two or more pins and carry no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "## routing"
puts $report "unrouted_nets $unrouted"
close $report
puts "corners.tcl: wrote $report_path"
