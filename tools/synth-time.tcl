# Static timing of a netlist of cmb_top built in parts (make synth-boxed and
# synth-join), called from synth.mk

# Words: top, netlist, sdc, out, libs, lefs, parts (instances of the parts,
# boxes or flattened), ideal (registers whose output starts an ideal network)
# sources (registers whose worst path and fan-out are reported) and verdict
# (whole, or borders where the parts' own runs judge the paths inside them),
# each as key=value.
set settings [dict create lefs {} parts {} ideal {} sources {} verdict whole]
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
source [file join [file dirname [info script]] synth-report.tcl]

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

# The nets behind some drivers through buffers and inverters, and the number
# of other cell pins that they reach
proc buffer_tree {drivers} {
  set nets {}
  set loads 0
  array set seen {}
  for {set next 0} {$next < [llength $drivers]} {incr next} {
    set driver [lindex $drivers $next]
    foreach net [get_nets -of_objects $driver] {
      set name [get_full_name $net]
      if {[info exists seen($name)]} {
        continue
      }
      set seen($name) 1
      lappend nets $net
      foreach load [get_pins -of_objects $net -filter "direction==input"] {
        set cell [get_cells -of_objects $load]
        if {[get_property $cell is_buffer] || [get_property $cell is_inverter]} {
          lappend drivers {*}[get_pins -of_objects $cell -filter "direction==output"]
        } else {
          incr loads
        }
      }
    }
  }
  return [list $nets $loads]
}

proc register_outputs {pattern} {
  set cells [get_cells -quiet $pattern]
  if {[llength $cells] == 0} {
    return -code error "no register $pattern"
  }
  return [get_pins -of_objects $cells -filter "direction==output"]
}

# Reset networks are left unbuffered for layout, so before layout they are
# ideal: the nets behind each named register, through buffers and inverters.
set reset_nets {}
if {[llength [dict get $settings ideal]] > 0} {
  set drivers {}
  foreach pattern [dict get $settings ideal] {
    lappend drivers {*}[register_outputs $pattern]
  }
  set reset_nets [lindex [buffer_tree $drivers] 0]
  set_ideal_network $reset_nets
}

report_design_area > $out/area.txt
report_check_types > $out/design_rules.txt

set summary [open $out/summary.txt w]
set failures {}
puts $summary "top $top"
if {[llength [dict get $settings ideal]] > 0} {
  puts $summary "ideal_nets [llength $reset_nets]"
}
set failures [concat $failures [report_counts $summary $out]]
set clock_failures [report_clocks $summary $out]
report_crossings $summary $out
if {[dict get $settings verdict] eq "borders"} {
  foreach failure $clock_failures {
    puts $summary "inside a part, judged by its own run: $failure"
  }
} else {
  set failures [concat $failures $clock_failures]
}

proc worst_path {out args} {
  report_checks {*}$args -format end -path_count 1 > $out/border.tmp
  set handle [open $out/border.tmp r]
  set text [read $handle]
  close $handle
  if {![regexp {Endpoint (\S+), slack (-?[0-9.]+)} $text match endpoint worst]} {
    return {}
  }
  return [list $worst $endpoint]
}

proc lower_path {first second} {
  if {[llength $first] == 0} {
    return $second
  }
  if {[llength $second] == 0 || [lindex $first 0] <= [lindex $second 0]} {
    return $first
  }
  return $second
}

# Paths that cross a border between parts, each part alone. A box is a cell
# whose pins are the border. A flattened part is the set of registers named
# below it, and its border paths run between them and every other register.
set parts [dict get $settings parts]
set flat_parts {}
array set box_pins {}
foreach part $parts {
  set pins [get_pins -quiet -of_objects [get_cells -quiet $part]]
  if {[llength $pins] > 0} {
    set box_pins($part) $pins
  } else {
    lappend flat_parts $part
  }
}
if {[llength $flat_parts] > 0} {
  array set part_cells {}
  array set part_data {}
  set rest_cells {}
  set rest_data {}
  foreach part $flat_parts {
    set part_cells($part) {}
    set part_data($part) {}
  }
  proc owner_of {name parts} {
    foreach part $parts {
      if {[string match "$part.*" $name]} {
        return $part
      }
    }
    return ""
  }
  foreach cell [all_registers -cells -edge_triggered] {
    set owner [owner_of [get_full_name $cell] $flat_parts]
    if {$owner eq ""} {
      lappend rest_cells $cell
    } else {
      lappend part_cells($owner) $cell
    }
  }
  foreach pin [all_registers -data_pins] {
    set owner [owner_of [get_full_name $pin] $flat_parts]
    if {$owner eq ""} {
      lappend rest_data $pin
    } else {
      lappend part_data($owner) $pin
    }
  }
}

set border_report [open $out/borders.txt w]
file delete $out/border_paths.txt
foreach part $parts {
  if {[info exists box_pins($part)]} {
    set worst [worst_path $out -through $box_pins($part)]
    set through [list -through $box_pins($part)]
  } elseif {[llength $part_cells($part)] == 0} {
    lappend failures "no registers below $part"
    continue
  } else {
    set other_cells $rest_cells
    set other_data $rest_data
    foreach other $flat_parts {
      if {$other ne $part} {
        lappend other_cells {*}$part_cells($other)
        lappend other_data {*}$part_data($other)
      }
    }
    set worst [lower_path [worst_path $out -from $other_cells -to $part_data($part)] \
                          [worst_path $out -from $part_cells($part) -to $other_data]]
  }
  if {[llength $worst] == 0} {
    lappend failures "no path across the border of $part"
    continue
  }
  lassign $worst slack endpoint
  puts $border_report [format "%-40s %10.1f  %s" $part $slack $endpoint]
  puts $summary "border $part worst_setup_slack [format %.1f $slack]"
  if {$slack < 0} {
    lappend failures "border of $part misses by [format %.1f [expr {-$slack}]] ps"
  }
  if {[info exists box_pins($part)]} {
    report_checks -through $box_pins($part) -path_count 2 >> $out/border_paths.txt
  }
}
close $border_report

# The pins of every box by port, worst path through each port of all boxes
if {[array size box_pins] > 0} {
  array set port_pins {}
  foreach part [array names box_pins] {
    foreach pin $box_pins($part) {
      set name [lindex [split [get_full_name $pin] /] end]
      regsub {\[[0-9]+\]$} $name {} port
      # The functional ports reach the chip's ports and are timed in the group runs
      if {[regexp {^(clk|func_|mem_)} $port]} {
        continue
      }
      lappend port_pins($port) $pin
      set port_direction($port) [get_property $pin direction]
    }
  }
  set port_report [open $out/border_ports.txt w]
  foreach port [lsort [array names port_pins]] {
    set worst [worst_path $out -through $port_pins($port)]
    if {[llength $worst] == 0} {
      puts $port_report [format "%-28s %-6s %5d pins  untimed" $port $port_direction($port) \
        [llength $port_pins($port)]]
      continue
    }
    lassign $worst slack endpoint
    puts $port_report [format "%-28s %-6s %5d pins  %10.1f  %s" $port $port_direction($port) \
      [llength $port_pins($port)] $slack $endpoint]
  }
  close $port_report
}

# Broadcast registers: the cell pins that their nets reach through buffers, and their worst path
set source_report [open $out/sources.txt w]
file delete $out/source_paths.txt
foreach pattern [dict get $settings sources] {
  set cells [get_cells -quiet $pattern]
  if {[llength $cells] == 0} {
    lappend failures "no register $pattern"
    continue
  }
  set fanout [lindex [buffer_tree [get_pins -of_objects $cells -filter "direction==output"]] 1]
  set worst [worst_path $out -from $cells]
  if {[llength $worst] == 0} {
    lappend failures "no path from $pattern"
    continue
  }
  lassign $worst slack endpoint
  puts $source_report [format "%-40s %4d registers  %6d loads  %10.1f  %s" $pattern [llength $cells] \
    $fanout $slack $endpoint]
  puts $summary "source $pattern loads $fanout worst_setup_slack [format %.1f $slack]"
  if {$slack < 0} {
    lappend failures "$pattern misses by [format %.1f [expr {-$slack}]] ps"
  }
  report_checks -from $cells -path_count 1 >> $out/source_paths.txt
}
close $source_report
file delete $out/border.tmp

report_units $out

if {[llength $failures] == 0} {
  puts $summary "result pass"
} else {
  puts $summary "result fail: [join $failures {; }]"
}
close $summary
exit [expr {[llength $failures] == 0 ? 0 : 1}]
