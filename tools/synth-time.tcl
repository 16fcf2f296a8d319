# Static timing of a joined netlist (make synth-join), called from synth.mk

# Words: top, netlist, sdc, out, libs, lefs, boxes (instances whose pins are
# the borders between parts), each as key=value.
set settings [dict create lefs {} boxes {}]
foreach word $argv {
  set split_at [string first = $word]
  if {$split_at < 1} {
    puts stderr "synth-time.tcl: word '$word' is not key=value"
    exit 2
  }
  dict set settings [string range $word 0 [expr {$split_at - 1}]] \
    [string range $word [expr {$split_at + 1}] end]
}
foreach key {top netlist sdc out libs} {
  if {![dict exists $settings $key]} {
    puts stderr "synth-time.tcl: $key= is missing"
    exit 2
  }
}
set top [dict get $settings top]
set out [dict get $settings out]
file mkdir $out

# Libraries, netlist and constraints
foreach lib [dict get $settings libs] {
  read_liberty $lib
}
foreach lef [dict get $settings lefs] {
  read_lef $lef
}
read_verilog [dict get $settings netlist]
link_design -as_written $top
read_sdc [dict get $settings sdc]

report_design_area > $out/area.txt
report_check_types > $out/design_rules.txt

set summary [open $out/summary.txt w]
set failures {}
set flops   [llength [all_registers -cells -edge_triggered]]
set latches [llength [all_registers -cells -level_sensitive]]
puts $summary "top $top"
puts $summary "flops $flops"
puts $summary "latches $latches"
set handle [open $out/area.txt r]
puts $summary "area [lindex [read $handle] end]"
close $handle
if {$latches != 0} {
  lappend failures "$latches latches"
}

# Worst setup slack and paths per capturing clock
file delete $out/paths.txt
foreach clock [all_clocks] {
  set name [get_full_name $clock]
  report_checks -to [get_clocks $name] -format end -path_count 1 > $out/worst_$name.txt
  set handle [open $out/worst_$name.txt r]
  set worst_line [read $handle]
  close $handle
  if {![regexp {slack (-?[0-9.]+)} $worst_line match worst]} {
    puts $summary "clock $name period [get_property $clock period] worst_setup_slack none"
    lappend failures "nothing timed on clock $name"
    continue
  }
  puts $summary "clock $name period [get_property $clock period] worst_setup_slack [format %.1f $worst]"
  if {$worst < 0} {
    lappend failures "clock $name misses by [format %.1f [expr {-$worst}]] ps"
  }
  set paths [open $out/paths.txt a]
  puts $paths "==== clock $name"
  close $paths
  report_checks -to [get_clocks $name] -path_count 10 >> $out/paths.txt
}

set design_worst [worst_slack -max]
if {$design_worst >= 1e29} {
  puts $summary "worst_setup_slack none"
  lappend failures "no path is timed"
} else {
  puts $summary "worst_setup_slack [format %.1f $design_worst]"
}
puts $summary "total_negative_slack [format %.1f [total_negative_slack -max]]"

# Paths that cross a border between parts, each border alone
set border_report [open $out/borders.txt w]
foreach box [dict get $settings boxes] {
  set pins [get_pins -of_objects [get_cells $box]]
  if {[llength $pins] == 0} {
    lappend failures "no pins on $box"
    continue
  }
  report_checks -through $pins -format end -path_count 1 > $out/border.tmp
  set handle [open $out/border.tmp r]
  set text [read $handle]
  close $handle
  if {![regexp {Endpoint (\S+), slack (-?[0-9.]+)} $text match endpoint worst]} {
    lappend failures "no path through $box"
    continue
  }
  puts $border_report [format "%-40s %10.1f  %s" $box $worst $endpoint]
  puts $summary "border $box worst_setup_slack [format %.1f $worst]"
  report_checks -through $pins -path_count 2 >> $out/border_paths.txt
}
close $border_report
file delete $out/border.tmp

# Worst slack by unit instance, from every register data pin and output port
array set unit_worst {}
array set unit_ends {}
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set name [get_full_name $pin]
  set unit [join [lrange [split $name /] 0 end-2] /]
  if {$unit eq ""} {
    set unit "(top)"
  }
  if {![info exists unit_worst($unit)] || $slack < $unit_worst($unit)} {
    set unit_worst($unit) $slack
    set unit_ends($unit) $name
  }
}
set unit_report [open $out/units.txt w]
foreach unit [lsort [array names unit_worst]] {
  puts $unit_report [format "%-60s %10.1f  %s" $unit $unit_worst($unit) $unit_ends($unit)]
}
close $unit_report

if {[llength $failures] == 0} {
  puts $summary "result pass"
} else {
  puts $summary "result fail: [join $failures {; }]"
}
close $summary
exit [expr {[llength $failures] == 0 ? 0 : 1}]
