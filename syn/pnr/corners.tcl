# worst and total negative slack of every corner, in ps
proc report_corners {stage {final 0}} {
  set report [open [file join $::env(REPORTS_DIR) ${stage}_corners.rpt] w]
  foreach corner $::env(CORNERS) {
    foreach {check min_max} {setup -max hold -min} {
      set wns [sta::worst_slack -corner $corner $min_max]
      set tns [sta::total_negative_slack -corner $corner $min_max]
      puts $report [format "%s %s wns %.1f tns %.1f" $corner $check $wns $tns]
    }
  }

  if {$final} {
    report_layout $report
    report_constraints $report
  }
  close $report
}

proc report_layout {report} {
  set block [ord::get_db_block]

  # signal nets with two or more pins and no wire
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins >= 2 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $report "unrouted $unrouted"

  # placed macros, cells other than fill, taps and end caps, and the die
  set macros 0
  set placed 0
  set cells 0
  foreach inst [$block getInsts] {
    set type [[$inst getMaster] getType]
    if {![string match {CORE_SPACER*} $type] && ![string match {*TAP*} $type] &&
        ![string match {ENDCAP*} $type]} {
      incr cells
    }
    if {[[$inst getMaster] isBlock]} {
      incr macros
      if {[$inst getPlacementStatus] in {PLACED LOCKED FIRM COVER}} {
        incr placed
      }
    }
  }
  puts $report "macros $macros placed $placed"
  puts $report "cells $cells"
  set die [$block getDieArea]
  set unit [$block getDbUnitsPerMicron]
  puts $report [format "die %.3f %.3f" \
    [expr {double([$die dx]) / $unit}] [expr {double([$die dy]) / $unit}]]
}

# clocks, port delays, unconstrained endpoints and exceptions, as timed at the end
proc report_constraints {report} {
  foreach clk [all_clocks] {
    set period [expr {[sta::time_ui_sta [get_property $clk period]] * 1e12}]
    set sources [lmap source [get_property $clk sources] {get_full_name $source}]
    puts $report [string trimright [format "clock %s period %.1f sources %s" \
      [get_name $clk] $period [join $sources]]]
  }

  # the live constraints are read back through write_sdc, because STA has no query for the
  # edges and min/max of a port delay or for the list of exceptions
  set sdc_file [file tempfile sdc_name chc_constraints.sdc]
  close $sdc_file
  write_sdc -no_timestamp $sdc_name
  set commands [read_sdc_commands $sdc_name]
  file delete $sdc_name

  report_port_delays $report $commands
  report_unconstrained $report
  report_exceptions $report $commands
}

# commands of an SDC file with their continuation lines joined
proc read_sdc_commands {path} {
  set channel [open $path r]
  set commands {}
  set command ""
  while {[gets $channel line] >= 0} {
    if {[string index $line end] eq "\\"} {
      append command [string range $line 0 end-1] " "
      continue
    }
    append command $line
    if {[string trim $command] ne "" && [string index [string trim $command] 0] ne "#"} {
      lappend commands [string trim $command]
    }
    set command ""
  }
  close $channel
  return $commands
}

# every data port needs a clocked max and min delay on both edges. a delay
# given without -rise/-fall covers both edges, and one without -min/-max
# covers both checks
proc report_port_delays {report commands} {
  set needed {}
  foreach port [all_inputs -no_clocks] {
    lappend needed in [get_full_name $port]
  }
  foreach port [all_outputs] {
    lappend needed out [get_full_name $port]
  }

  array set given {}
  foreach command $commands {
    set words [split [regsub -all {\s+} $command " "] " "]
    switch -- [lindex $words 0] {
      set_input_delay {set direction in}
      set_output_delay {set direction out}
      default {continue}
    }
    if {"-clock" ni $words && "-reference_pin" ni $words} {
      continue
    }
    set edges {rise fall}
    if {"-rise" in $words && "-fall" ni $words} {set edges rise}
    if {"-fall" in $words && "-rise" ni $words} {set edges fall}
    set checks {max min}
    if {"-max" in $words && "-min" ni $words} {set checks max}
    if {"-min" in $words && "-max" ni $words} {set checks min}
    foreach {- braced bare} [regexp -all -inline {get_ports (?:\{([^\}]*)\}|([^\s\]]+))} $command] {
      foreach name [split [string trim "$braced$bare"]] {
        foreach edge $edges {
          foreach check $checks {
            lappend given($direction,$name) "$edge $check"
          }
        }
      }
    }
  }

  set ports 0
  set missing {max {} min {}}
  foreach {direction name} $needed {
    incr ports
    set delays {}
    if {[info exists given($direction,$name)]} {
      set delays $given($direction,$name)
    }
    foreach check {max min} {
      if {"rise $check" ni $delays || "fall $check" ni $delays} {
        dict lappend missing $check $name
      }
    }
  }
  puts $report [format "ports %d lacking max %d lacking min %d" $ports \
    [llength [dict get $missing max]] [llength [dict get $missing min]]]
  foreach check {max min} {
    foreach name [lrange [dict get $missing $check] 0 9] {
      puts $report "port $name lacks $check"
    }
  }
}

# endpoints with no clocked arrival or no required time. check_setup prints
# nothing when there are none, so any other line it prints leaves the count
# unread and fails the check
proc report_unconstrained {report} {
  with_output_to_variable text {check_setup -verbose -unconstrained_endpoints}
  set count 0
  set pins {}
  set unread 0
  foreach line [split $text "\n"] {
    if {[string trim $line] eq ""} {
      continue
    }
    if {[regexp {There (?:is|are) (\d+) unconstrained endpoints?\.} $line - number]} {
      set count $number
    } elseif {[regexp {^\s+(\S+)$} $line - pin]} {
      lappend pins $pin
    } else {
      set unread 1
    }
  }
  if {$unread || [llength $pins] != $count} {
    puts $report "unconstrained endpoints unread"
    return
  }
  puts $report "unconstrained endpoints $count"
  foreach pin [lrange $pins 0 9] {
    puts $report "endpoint $pin unconstrained"
  }
}

# path exceptions, and the commands that cut paths as an exception does.
# group_path only sorts paths into reports, so it is left out
proc report_exceptions {report commands} {
  set kinds {set_false_path set_multicycle_path set_max_delay set_min_delay set_clock_groups
    set_disable_timing}
  set counts [dict create]
  foreach command $commands {
    set name [lindex [split $command] 0]
    if {$name in $kinds} {
      dict incr counts $name
    }
  }
  set total [tcl::mathop::+ 0 {*}[dict values $counts]]
  puts $report [string trimright "exceptions $total $counts"]
}
