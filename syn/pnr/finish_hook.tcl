source [file join [file dirname [info script]] corners.tcl]
report_corners 6_finish 1
