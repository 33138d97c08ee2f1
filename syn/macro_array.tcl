# Macros in one regular array at the centre of the core, in the order of their instance names,
# with the halo's width of cell sites between neighbours. Every macro has the same orientation
# and pitch, so the clock tree reaches clusters of equal load over equal distances.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]
if {$count == 0} {
  error "macro_array.tcl: the piece has no macros"
}

# The pitch is that of the largest master, so mixed masters keep the same grid
set width 0
set height 0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set width [expr {max($width, [$master getWidth])}]
  set height [expr {max($height, [$master getHeight])}]
}
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap_x [expr {round(2 * $halo_x * $dbu)}]
set gap_y [expr {round(2 * $halo_y * $dbu)}]

set core [$block getCoreArea]
set core_w [expr {[$core xMax] - [$core xMin]}]
set core_h [expr {[$core yMax] - [$core yMin]}]

# The column count whose array is closest in aspect to the core and fits it, first among the
# counts that fill every row, then among all
set best {}
foreach pass {full any} {
  for {set cols 1} {$cols <= $count} {incr cols} {
    if {$pass eq "full" && $count % $cols != 0} {
      continue
    }
    set rows [expr {($count + $cols - 1) / $cols}]
    set array_w [expr {$cols * $width + ($cols - 1) * $gap_x}]
    set array_h [expr {$rows * $height + ($rows - 1) * $gap_y}]
    if {$array_w > $core_w || $array_h > $core_h} {
      continue
    }
    set miss [expr {abs(log(double($array_w) / $array_h) - log(double($core_w) / $core_h))}]
    if {$best eq "" || $miss < [lindex $best 0]} {
      set best [list $miss $cols $rows $array_w $array_h]
    }
  }
  if {$best ne ""} {
    break
  }
}
if {$best eq ""} {
  error "macro_array.tcl: $count macros with their gaps do not fit the core"
}
lassign $best miss cols rows array_w array_h
set x0 [expr {[$core xMin] + ($core_w - $array_w) / 2}]
set y0 [expr {[$core yMin] + ($core_h - $array_h) / 2}]
puts "macro_array.tcl: $count macros in $cols columns and $rows rows,\
  [expr {$array_w / double($dbu)}] by [expr {$array_h / double($dbu)}] um"

set index 0
foreach entry $macros {
  set col [expr {$index % $cols}]
  set row [expr {$index / $cols}]
  set x [expr {($x0 + $col * ($width + $gap_x)) / double($dbu)}]
  set y [expr {($y0 + $row * ($height + $gap_y)) / double($dbu)}]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation R0
  incr index
}
