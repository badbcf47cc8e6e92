# Macro placement by memory

# Write each macro's corner and, for each memory (one RAM wrapper), the widest
# gap between two of its macros (edge to edge) and the number of other macros
# inside its bounding box
proc report_macro_rows {path} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set boxes [dict create]
  set groups [dict create]
  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    set name [$inst getName]
    set box [$inst getBBox]
    dict set boxes $name [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
    regsub {\.g_macros\..*$} $name {} memory
    dict lappend groups $memory $name
  }

  set handle [open $path w]
  foreach name [lsort -dictionary [dict keys $boxes]] {
    lassign [dict get $boxes $name] x0 y0 x1 y1
    puts $handle [format "macro %s %.3f %.3f %.3f %.3f" $name \
      [expr {double($x0) / $dbu}] [expr {double($y0) / $dbu}] [expr {double($x1) / $dbu}] [expr {double($y1) / $dbu}]]
  }
  dict for {memory names} $groups {
    set gap 0
    set x0 {}
    foreach name $names {
      lassign [dict get $boxes $name] ax0 ay0 ax1 ay1
      if {$x0 eq {}} {
        lassign [list $ax0 $ay0 $ax1 $ay1] x0 y0 x1 y1
      }
      set x0 [expr {min($x0, $ax0)}]
      set y0 [expr {min($y0, $ay0)}]
      set x1 [expr {max($x1, $ax1)}]
      set y1 [expr {max($y1, $ay1)}]
      foreach other $names {
        lassign [dict get $boxes $other] bx0 by0 bx1 by1
        set dx [expr {max(0, max($bx0 - $ax1, $ax0 - $bx1))}]
        set dy [expr {max(0, max($by0 - $ay1, $ay0 - $by1))}]
        set gap [expr {max($gap, hypot($dx, $dy))}]
      }
    }

    # Count the macros of other memories that overlap the memory's bounding box
    set between 0
    dict for {other box} $boxes {
      if {[lsearch -exact $names $other] >= 0} {
        continue
      }
      lassign $box bx0 by0 bx1 by1
      if {$bx0 < $x1 && $bx1 > $x0 && $by0 < $y1 && $by1 > $y0} {
        incr between
      }
    }
    puts $handle [format "memory %s macros %d widest_gap_um %.3f others_between %d" $memory \
      [llength $names] [expr {$gap / $dbu}] $between]
  }
  close $handle
}
