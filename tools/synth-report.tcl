# Reports shared by synth.tcl and synth-time.tcl. Each proc writes its lines
# into the open summary or its own file in out, and returns its failures.

proc report_counts {summary out} {
  set failures {}
  set flops   [llength [all_registers -cells -edge_triggered]]
  set latches [llength [all_registers -cells -level_sensitive]]
  puts $summary "flops $flops"
  puts $summary "latches $latches"
  set handle [open $out/area.txt r]
  puts $summary "area [lindex [read $handle] end]"
  close $handle
  if {$latches != 0} {
    lappend failures "$latches latches"
  }
  return $failures
}

# Worst setup slack and paths per capturing clock, then the design's worst and TNS
proc report_clocks {summary out} {
  set failures {}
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
  return $failures
}

# Worst slack by unit instance, from every register data pin and output port
proc report_units {out} {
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
  return {}
}

# Setup slack at every port bit, read back by synth-boxlib; untimed is none
proc report_ports {out} {
  set port_report [open $out/ports.txt w]
  foreach direction {input output} ports [list [all_inputs -no_clocks] [all_outputs]] {
    foreach port $ports {
      set slack [get_property $port slack_max]
      set figure [expr {$slack >= 1e29 ? "none" : [format %.1f $slack]}]
      puts $port_report "$direction [get_full_name $port] $figure"
    }
  }
  close $port_report
  return {}
}

# Every timed path between two clocks, one line per endpoint in crossings.txt,
# and the count and worst slack of each pair of clocks in the summary. Paths
# that the constraints cut do not appear.
proc report_crossings {summary out} {
  set report [open $out/crossings.txt w]
  foreach launch [all_clocks] {
    foreach capture [all_clocks] {
      set from [get_full_name $launch]
      set to [get_full_name $capture]
      if {$from eq $to} {
        continue
      }
      report_checks -from [get_clocks $from] -to [get_clocks $to] -format end -path_count 100000 \
        > $out/crossing.tmp
      set handle [open $out/crossing.tmp r]
      set text [read $handle]
      close $handle
      set count 0
      set worst {}
      foreach {match endpoint slack startpoint} \
        [regexp -all -inline -line {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $text] {
        puts $report [format "%-4s -> %-4s %10.1f  %s  from %s" $from $to $slack $endpoint $startpoint]
        incr count
        if {$worst eq {} || $slack < $worst} {
          set worst $slack
        }
      }
      set figure [expr {$worst eq {} ? "none" : [format %.1f $worst]}]
      puts $summary "crossing $from $to endpoints $count worst_setup_slack $figure"
    }
  }
  file delete $out/crossing.tmp
  close $report
  return {}
}
