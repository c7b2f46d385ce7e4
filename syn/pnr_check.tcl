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
# One path per group, so the clock's data paths and the reset's recovery and removal checks
# are each seen. Their worst slacks are written apart, and every one must be read. A unit
# without rst_n has no flop with an asynchronous reset and so no recovery or removal check.
set has_reset [expr {[llength [get_ports -quiet rst_n]] > 0}]
foreach corner $::env(CORNERS) {
  foreach {delay data_kind reset_kind} {max setup recovery min hold removal} {
    array unset worst
    foreach path_end [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
        -sort_by_slack] {
      set kind [expr {[$path_end check_role] in {recovery removal} ? $reset_kind : $data_kind}]
      set slack [$path_end slack]
      if {![info exists worst($kind)] || $slack < [lindex $worst($kind) 0]} {
        set worst($kind) [list $slack [get_full_name [$path_end pin]]]
      }
    }
    foreach kind [list $data_kind $reset_kind] {
      if {![info exists worst($kind)]} {
        if {$kind eq $reset_kind && !$has_reset} {
          puts $summary "$corner $kind slack none, no rst_n port"
        } else {
          puts $summary "$corner $kind slack none"
          lappend failures "no $kind path at $corner"
        }
        continue
      }
      # Judged before rounding, so that a slack just below zero cannot print as -0.0 and pass.
      lassign $worst($kind) slack endpoint
      puts $summary "$corner $kind slack [sta::format_time $slack 1] at $endpoint"
      if {$slack < 0.0} {
        lappend failures "$kind slack [sta::format_time $slack 3] at $corner"
      }
    }
  }
}

if {[llength $failures] > 0} {
  puts $summary "PNR FAIL: [join $failures {, }]"
} else {
  puts $summary "PNR PASS"
}
close $summary
