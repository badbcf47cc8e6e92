# Macro rows by memory

# Pack the macros in rows from the lower left corner of the core, in the order of
# their names, so that the columns and words of one memory stand side by side. The
# placer otherwise groups macros by type, because the netlist it is given is flat.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Collect the macros of each memory
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set groups [dict create]
foreach name [lsort -dictionary $macros] {
  regsub {\.[^.]+\.g_macros\..*$} $name {} memory
  dict lappend groups $memory $name
}
puts "macro rows: [llength $macros] macros in [dict size $groups] memories"

# Place each memory whole, starting a new row where it does not fit
set gap_x [expr {round(2 * $halo_x * $dbu)}]
set gap_y [expr {round(2 * $halo_y * $dbu)}]
set left [expr {[$core xMin] + round($halo_x * $dbu)}]
set x $left
set y [expr {[$core yMin] + round($halo_y * $dbu)}]
set row_height 0
dict for {memory names} $groups {
  set width 0
  foreach name $names {
    set master [[$block findInst $name] getMaster]
    set width [expr {$width + [$master getWidth] + $gap_x}]
  }
  if {$x > $left && $x + $width > [$core xMax]} {
    set x $left
    set y [expr {$y + $row_height + $gap_y}]
    set row_height 0
  }
  foreach name $names {
    set inst [$block findInst $name]
    set master [$inst getMaster]

    # Let the placer snap the corner to the tracks, then lock it
    place_macro -macro_name $name -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
      -orientation R0
    $inst setPlacementStatus FIRM
    lassign [$inst getLocation] placed_x placed_y
    puts [format "macro rows: %s at %.3f %.3f" $name [expr {double($placed_x) / $dbu}] [expr {double($placed_y) / $dbu}]]
    set x [expr {max($x, $placed_x) + [$master getWidth] + $gap_x}]
    set row_height [expr {max($row_height, $placed_y - $y + [$master getHeight])}]
  }
  if {$y + $row_height > [$core yMax]} {
    error "macro rows: memory $memory reaches past the top of the core"
  }
}
