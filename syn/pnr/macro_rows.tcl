# Macro rows by memory

# Group the macros by the parent of their RAM wrapper, in the order of their names, so
# that the columns and words of one memory stand side by side. A wrapper at the top of
# the layout has no parent, so its macros form a group of their own.
proc macro_row_groups {block} {
  set macros {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock]} {
      lappend macros [$inst getName]
    }
  }
  set groups [dict create]
  foreach name [lsort -dictionary $macros] {
    if {![regsub {\.[^.]+\.g_macros\..*$} $name {} memory]} {
      regsub {\.g_macros\..*$} $name {} memory
    }
    dict lappend groups $memory $name
  }
  return $groups
}

# Pack the groups in rows from the lower left corner of the core box (DBU), each memory
# whole, with twice the halo between macros and rows. The command place is called with
# the instance and the corner asked for, and returns the corner it took. The result is
# empty when every macro lies inside the box, otherwise the reason why one does not.
proc pack_macro_rows {block box halo_x halo_y place} {
  set dbu [$block getDbUnitsPerMicron]
  lassign $box box_x0 box_y0 box_x1 box_y1
  set gap_x [expr {round(2 * $halo_x * $dbu)}]
  set gap_y [expr {round(2 * $halo_y * $dbu)}]
  set left [expr {$box_x0 + round($halo_x * $dbu)}]
  set x $left
  set y [expr {$box_y0 + round($halo_y * $dbu)}]
  set row_height 0

  dict for {memory names} [macro_row_groups $block] {
    # Start a new row where the memory does not fit beside the last one
    set width 0
    foreach name $names {
      set master [[$block findInst $name] getMaster]
      set width [expr {$width + [$master getWidth] + $gap_x}]
    }
    if {$x > $left && $x + $width > $box_x1} {
      set x $left
      set y [expr {$y + $row_height + $gap_y}]
      set row_height 0
    }

    # Place its macros left to right
    foreach name $names {
      set inst [$block findInst $name]
      set master [$inst getMaster]
      lassign [{*}$place $inst $x $y] placed_x placed_y
      if {$placed_x + [$master getWidth] > $box_x1} {
        return "memory $memory reaches past the right edge"
      }
      set x [expr {max($x, $placed_x) + [$master getWidth] + $gap_x}]
      set row_height [expr {max($row_height, $placed_y - $y + [$master getHeight])}]
    }
    if {$y + $row_height > $box_y1} {
      return "memory $memory reaches past the top"
    }
  }
  return {}
}
