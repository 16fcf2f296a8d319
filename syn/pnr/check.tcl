# Sign-off checks of the routed layout: unrouted nets, router DRC count, setup
# slack and hold slack against the sign-off hold margin at both corners. Writes
# check.txt in the reports folder and exits 1 on any miss.

set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set failures {}

# Design at both corners, with the extracted parasitics of the final step
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
if {![file exists $results/6_final.spef]} {
  lappend failures "no extracted parasitics"
} else {
  read_spef $results/6_final.spef
}

set summary [open $reports/check.txt w]
set hold_margin $::env(SIGNOFF_HOLD_MARGIN)
puts $summary "hold_margin $hold_margin"

# Unrouted nets: a signal net with two or more pins and no wire
set unrouted 0
set block [ord::get_db_block]
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted_nets $unrouted"
if {$unrouted != 0} {
  lappend failures "$unrouted unrouted nets"
}

# Violations in a router DRC report, one entry each
proc count_violations {path} {
  set handle [open $path r]
  set count [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
  return $count
}

# Router DRC from the detailed router's report
set drc_file $reports/5_route_drc.rpt
if {![file exists $drc_file]} {
  lappend failures "no router DRC report"
  puts $summary "route_drc none"
} else {
  set drc [count_violations $drc_file]
  puts $summary "route_drc $drc"
  if {$drc != 0} {
    lappend failures "$drc router DRC violations"
  }
}

# Router DRC on the final layout, fill included
set final_file $reports/check_drc.rpt
file delete -force $final_file
if {[catch {drt::check_drc -output_file $final_file} message] || ![file exists $final_file]} {
  lappend failures "no DRC check of the final layout"
  puts $summary "final_drc none"
} else {
  set final_drc [count_violations $final_file]
  puts $summary "final_drc $final_drc"
  if {$final_drc != 0} {
    lappend failures "$final_drc DRC violations in the final layout"
  }
}

# Worst setup and hold slack per corner. The report holds the worst path of
# each path group (each clock, and the delay limits between the clocks), so
# the lowest of them counts.
foreach corner $::env(CORNERS) {
  foreach {kind limit} {setup max hold min} {
    set path_file $reports/check_${kind}_$corner.txt
    report_checks -path_delay $limit -corner $corner -digits 1 > $path_file
    set handle [open $path_file r]
    set text [read $handle]
    close $handle
    set slack {}
    foreach {match figure verdict} [regexp -all -inline {(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)} $text] {
      if {$slack eq {} || $figure < $slack} {
        set slack $figure
      }
    }
    if {$slack eq {}} {
      lappend failures "no $kind slack at $corner"
      puts $summary "${kind}_slack_$corner none"
      continue
    }
    puts $summary "${kind}_slack_$corner $slack"
    if {$slack < 0} {
      lappend failures "$kind misses by [expr {-$slack}] ps at $corner"
    } elseif {$kind eq "hold" && $slack < $hold_margin} {
      lappend failures "hold slack $slack ps under the $hold_margin ps margin at $corner"
    }
  }
}

if {[llength $failures] == 0} {
  puts $summary "result pass"
} else {
  puts $summary "result fail: [join $failures {; }]"
}
close $summary
exit [expr {[llength $failures] == 0 ? 0 : 1}]
