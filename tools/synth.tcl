set settings [dict create -threads 1 -reset {} -stages {}]
set repeated {-lib -lef -param -include -dont_use -keep}
foreach name $repeated {
  dict set settings $name {}
}
set rtl_files {}

while {[llength $argv] > 0} {
  set argv [lassign $argv word]
  if {[string index $word 0] ne "-"} {
    lappend rtl_files $word
    continue
  }
  if {[llength $argv] == 0} {
    error "synth.tcl: $word needs a value"
  }
  set argv [lassign $argv value]
  if {$word in $repeated} {
    dict lappend settings $word $value
  } elseif {$word in {-top -out -sdc -rc -threads -reset -stages}} {
    dict set settings $word $value
  } else {
    error "synth.tcl: unknown option $word"
  }
}

foreach name {-top -out -sdc -lib} {
  if {![dict exists $settings $name] || [dict get $settings $name] eq ""} {
    error "synth.tcl: $name is required"
  }
}
if {[llength $rtl_files] == 0} {
  error "synth.tcl: no RTL files"
}

set top [dict get $settings -top]
set out [dict get $settings -out]
set reports [file join $out reports]
file delete -force $reports [file join $out ${top}.v]
file mkdir $reports

# libraries and wires
foreach lib [dict get $settings -lib] {
  read_liberty $lib
}
set_dont_use [dict get $settings -dont_use]
set lefs [dict get $settings -lef]
if {[llength $lefs] > 0} {
  read_lef {*}$lefs
}
if {[dict exists $settings -rc]} {
  flow_source [dict get $settings -rc]
}

# design
set rtl_options [list -top $top]
foreach dir [dict get $settings -include] {
  lappend rtl_options -include $dir
}
foreach param [dict get $settings -param] {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options {*}$rtl_files

# units kept whole, with the ports of the text, so that each can be checked on its own
if {[llength [dict get $settings -keep]] > 0} {
  set_keep_hierarchy -ports {*}[dict get $settings -keep]
}

# keep each register in its written polarity so that equivalence checks
# can pair registers
set_design_rules -same_polarity
if {[dict get $settings -reset] ne ""} {
  set_reset_inputs [dict get $settings -reset]
}
set_thread_count [dict get $settings -threads]

read_sdc [dict get $settings -sdc]

# the inner stages guide the equivalence checker and leave the netlist as it is
if {[dict get $settings -stages] ne ""} {
  synthesize -stages [dict get $settings -stages]
} else {
  synthesize
}

write_netlist [file join $out ${top}.v]

# reports
report_results > [file join $reports results.rpt]
report_cell_usage > [file join $reports cells.rpt]

report_estimate -path_count 4 > [file join $reports estimate.rpt]

set design_file [open [file join $reports design.rpt] w]
puts $design_file "top $top"
foreach param [dict get $settings -param] {
  puts $design_file "parameter $param"
}
foreach clock [all_clocks] {
  puts $design_file "clock [get_name $clock] [get_property $clock period]"
}
set macro_count [dict create]
foreach cell [get_cells -filter is_macro==true] {
  dict incr macro_count [get_property $cell ref_name]
}
foreach name [lsort [dict keys $macro_count]] {
  puts $design_file "macro $name [dict get $macro_count $name]"
}
close $design_file

set data_inputs [all_inputs -no_clocks]
if {[dict get $settings -reset] ne ""} {
  set data_inputs [delete_from_list $data_inputs [get_ports [dict get $settings -reset]]]
}
set groups [dict create \
  reg2reg [list [all_registers] [all_registers]] \
  in2reg [list $data_inputs [all_registers]] \
  reg2out [list [all_registers] [all_outputs]] \
  in2out [list $data_inputs [all_outputs]]]

dict for {group ends} $groups {
  lassign $ends from to
  set file [file join $reports group_${group}.rpt]
  if {[llength $from] == 0 || [llength $to] == 0} {
    set channel [open $file w]
    puts $channel "no path is found"
    close $channel
    continue
  }
  report_checks -from $from -to $to -format end -digits 1 > $file
  report_checks -from $from -to $to -digits 1 > [file join $reports path_${group}.rpt]
}

report_checks -path_count 10000 -slack_max 0 -format end -digits 1 > [file join $reports failing.rpt]
report_checks -path_count 10 -slack_max 0 -digits 1 > [file join $reports failing_paths.rpt]
report_self_check > [file join $reports self_check.rpt]
