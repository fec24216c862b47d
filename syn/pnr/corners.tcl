# worst and total negative slack of every corner, in ps
proc report_corners {stage {count_unrouted 0}} {
  set report [open [file join $::env(REPORTS_DIR) ${stage}_corners.rpt] w]
  foreach corner $::env(CORNERS) {
    foreach {check min_max} {setup -max hold -min} {
      set wns [sta::worst_slack -corner $corner $min_max]
      set tns [sta::total_negative_slack -corner $corner $min_max]
      puts $report [format "%s %s wns %.1f tns %.1f" $corner $check $wns $tns]
    }
  }

  # signal nets with two or more pins and no wire
  if {$count_unrouted} {
    set unrouted 0
    foreach net [[ord::get_db_block] getNets] {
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
    set block [ord::get_db_block]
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
  close $report
}
