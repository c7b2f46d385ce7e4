# SIGNOFF FIGURES
# Runs at the end of the final report, on the routed block with its extracted parasitics.
set summary [open $::env(REPORTS_DIR)/udc_pnr.txt w]
set failures {}

# SIZE
# Fill, tap and decap cells are left out of the cell count and the utilization.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master isEndCap] || [string match -nocase "*tap*" [$master getName]] ||
      [string match -nocase "*decap*" [$master getName]]} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $summary "cells $cells"
puts $summary [format "core area %.1f um2" $core_area]
puts $summary [format "utilization %.1f%%" [expr {100.0 * $cell_area / $core_area}]]

# ROUTING
set open_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $summary "unrouted nets $open_nets"
if {$open_nets > 0} {
  lappend failures "$open_nets unrouted nets"
}

set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set handle [open $drc_file r]
  set drc_count [regexp -all -line {^\s*violation type} [read $handle]]
  close $handle
  puts $summary "router drc violations $drc_count"
  if {$drc_count > 0} {
    lappend failures "$drc_count router DRC violations"
  }
} else {
  puts $summary "router drc violations unknown"
  lappend failures "no router DRC report"
}

# TIMING PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check kind} {max setup min hold} {
    set path [lindex [find_timing_paths -path_delay $check -corner $corner -group_path_count 1] 0]
    if {$path eq ""} {
      puts $summary "$corner $kind slack none"
      lappend failures "no $kind path at $corner"
      continue
    }
    set slack [sta::format_time [$path slack] 1]
    puts $summary "$corner $kind slack $slack"
    if {$slack < 0} {
      lappend failures "$kind slack $slack at $corner"
    }
  }
}

if {[llength $failures] > 0} {
  puts $summary "PNR FAIL: [join $failures {, }]"
} else {
  puts $summary "PNR PASS"
}
close $summary
