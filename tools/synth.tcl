# Synthesis and timing reports of one build or one unit, called from synth.mk

# Words: top, list, sdc, out, libs, lefs, keep, params, blackbox, threads,
# max_fanout (a fan-out limit on the design, which makes synthesis buffer wide
# nets itself), figures (name and value pairs of the layout estimate) and
# stages (a folder for the equivalence checker's hints), each as key=value.
# Lists of several names are separated by spaces.
set settings [dict create keep {} params {} lefs {} blackbox {} max_fanout {} figures {} threads 2]
foreach word $argv {
  set split_at [string first = $word]
  if {$split_at < 1} {
    puts stderr "synth.tcl: word '$word' is not key=value"
    exit 2
  }
  dict set settings [string range $word 0 [expr {$split_at - 1}]] \
    [string range $word [expr {$split_at + 1}] end]
}
foreach key {top list sdc out libs} {
  if {![dict exists $settings $key]} {
    puts stderr "synth.tcl: $key= is missing"
    exit 2
  }
}
set top [dict get $settings top]
set out [dict get $settings out]
file mkdir $out

# Libraries and layout estimate
foreach lib [dict get $settings libs] {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
foreach lef [dict get $settings lefs] {
  read_lef $lef
}
if {[llength [dict get $settings figures]] > 0} {
  set_layout_estimate -figures [dict get $settings figures]
}
set_thread_count [dict get $settings threads]
source [file join [file dirname [info script]] synth-report.tcl]

# Sources. File lists are read as -F: paths count from the list's folder.
proc list_sources {list_file {from_list 1}} {
  set base [file dirname [file normalize $list_file]]
  set handle [open $list_file r]
  set words [regsub -all {(//|#)[^\n]*} [read $handle] {}]
  close $handle
  set sources {}
  set nested ""
  foreach word $words {
    if {$nested ne ""} {
      set from_nested [expr {$nested eq "-F"}]
      set path [expr {$from_nested ? [file join $base $word] : $word}]
      lappend sources {*}[list_sources $path $from_nested]
      set nested ""
    } elseif {$word eq "-F" || $word eq "-f"} {
      set nested $word
    } elseif {$from_list} {
      lappend sources [file join $base $word]
    } else {
      lappend sources $word
    }
  }
  return $sources
}

set read_options [list -top $top]
foreach param [dict get $settings params] {
  lappend read_options -parameter $param
}
foreach box [dict get $settings blackbox] {
  lappend read_options -blackbox $box
}
set sources [list_sources [dict get $settings list]]
read_rtl {*}$read_options {*}$sources
set_design_rules -same_polarity -no_loops

# Units keep their own hierarchy. Only modules below the top can be named,
# so the instance tree is taken from the sources first.
set children [dict create]
foreach source $sources {
  set handle [open $source r]
  set text [regsub -all {//[^\n]*} [read $handle] {}]
  close $handle
  foreach line [split $text \n] {
    if {[regexp {^\s*module\s+(\w+)} $line match name]} {
      set parent $name
      dict set children $parent {}
    } elseif {[info exists parent] && [regexp {^\s*(cmb_\w+)\s+(#|\w+\s*\()} $line match name]} {
      dict lappend children $parent $name
    }
  }
}
set below {}
set pending [list $top]
while {[llength $pending] > 0} {
  set pending [lassign $pending module]
  if {[lsearch -exact [dict get $settings blackbox] $module] >= 0} {
    continue
  }
  if {[dict exists $children $module]} {
    foreach child [dict get $children $module] {
      if {[lsearch -exact $below $child] < 0} {
        lappend below $child
        lappend pending $child
      }
    }
  }
}
foreach module [dict get $settings keep] {
  if {[lsearch -exact $below $module] >= 0 && [lsearch -exact [dict get $settings blackbox] $module] < 0} {
    set_keep_hierarchy $module
  }
}

read_sdc [dict get $settings sdc]
if {[dict get $settings max_fanout] ne ""} {
  set_max_fanout [dict get $settings max_fanout] [current_design]
}
if {[dict exists $settings stages]} {
  synthesize -stages [dict get $settings stages]
} else {
  synthesize
}
write_netlist $out/$top.v

# Reports
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_check_types > $out/design_rules.txt
report_estimate -path_count 4 > $out/estimate.txt

set summary [open $out/summary.txt w]
set failures {}

set cells   [llength [get_cells *]]
puts $summary "top $top"
puts $summary "params [join [dict get $settings params] ,]"
puts $summary "blackbox [join [dict get $settings blackbox] ,]"
puts $summary "cells $cells"
set failures [concat $failures [report_counts $summary $out]]
set failures [concat $failures [report_clocks $summary $out]]
report_crossings $summary $out
report_units $out
report_ports $out

# Flops by unit instance, not counting the units below it
array set unit_flops {}
foreach cell [all_registers -cells -edge_triggered] {
  set unit [join [lrange [split [get_full_name $cell] /] 0 end-1] /]
  if {$unit eq ""} {
    set unit "(top)"
  }
  if {![info exists unit_flops($unit)]} {
    set unit_flops($unit) 0
  }
  incr unit_flops($unit)
}
set flop_report [open $out/flops.txt w]
foreach unit [lsort [array names unit_flops]] {
  puts $flop_report [format "%-60s %8d" $unit $unit_flops($unit)]
}
close $flop_report

if {[llength $failures] == 0} {
  puts $summary "result pass"
} else {
  puts $summary "result fail: [join $failures {; }]"
}
close $summary
exit [expr {[llength $failures] == 0 ? 0 : 1}]
