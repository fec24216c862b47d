# writes the netlist of a layout database; the paths come from the environment
foreach name {LAYOUT_DB LAYOUT_NETLIST} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "layout_netlist.tcl: $name is not set"
  }
}

read_db $::env(LAYOUT_DB)
write_verilog $::env(LAYOUT_NETLIST)
