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
  }
  close $report
}
