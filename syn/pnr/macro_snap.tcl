# the pins of the 128x64 register file lie 0.024 um from its supply rails, and
# whether the router reaches them without a spacing fault depends on where the
# pin edge falls between the tracks. each such macro is moved sideways by less
# than 0.1 um to the nearest column offset that routed clean on a lone macro

set snap_masters {fakeregfile_128x64}

# clean stretch of the lower left x modulo snap_period, in um, for pins on the
# left (R0, MX) and on the right (MY, R180). of the clean stretches found, these
# lie furthest from a faulty offset (18 and 15 nm at their middles)
set snap_period 0.144
set snap_windows [dict create \
  left {{0.108 0.138}} \
  right {{0.123 0.147}}]

proc snap_target {x period windows} {
  set phase [expr {fmod($x, $period)}]
  set best {}
  foreach window $windows {
    lassign $window low high
    set middle [expr {($low + $high) / 2.0}]
    foreach shift [list -$period 0 $period] {
      set move [expr {$middle + $shift - $phase}]
      if {$best eq {} || abs($move) < abs($best)} {
        set best $move
      }
    }
  }
  return $best
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set moved {}

foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {[lsearch -exact $snap_masters $master] < 0} {
    continue
  }
  set orient [$inst getOrient]
  set side [expr {$orient in {R0 MX} ? "left" : "right"}]
  set x [[$inst getBBox] xMin]
  set y [[$inst getBBox] yMin]
  set move [snap_target [expr {double($x) / $dbu}] $snap_period [dict get $snap_windows $side]]
  if {$move eq {}} {
    error "macro_snap: no clean offset for $side pins"
  }

  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + round($move * $dbu)}] $y
  $inst setPlacementStatus $status
  lappend moved $inst
}

# moved macros must still keep clear of every other macro
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
foreach inst $moved {
  set box [$inst getBBox]
  foreach other $macros {
    if {$other eq $inst} {
      continue
    }
    set other_box [$other getBBox]
    if {[$box xMin] < [$other_box xMax] && [$other_box xMin] < [$box xMax] &&
        [$box yMin] < [$other_box yMax] && [$other_box yMin] < [$box yMax]} {
      error "macro_snap: [$inst getName] overlaps [$other getName]"
    }
  }
}
puts "macro_snap: [llength $moved] macros on clean column offsets"
