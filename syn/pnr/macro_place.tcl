# Macro rows by memory

# Pack the macros in rows from the lower left corner of the core, in the order of
# their names, so that the columns and words of one memory stand side by side. The
# placer otherwise groups macros by type, because the netlist it is given is flat.
source [file join [file dirname [info script]] macro_rows.tcl]

set block [ord::get_db_block]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Let the placer snap each corner to the tracks, then lock it
proc place_macro_row {inst x y} {
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  place_macro -macro_name [$inst getName] -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
    -orientation R0
  $inst setPlacementStatus FIRM
  lassign [$inst getLocation] placed_x placed_y
  puts [format "macro rows: %s at %.3f %.3f" [$inst getName] [expr {double($placed_x) / $dbu}] [expr {double($placed_y) / $dbu}]]
  return [list $placed_x $placed_y]
}

# Place each memory whole
set groups [macro_row_groups $block]
puts "macro rows: [llength [concat {*}[dict values $groups]]] macros in [dict size $groups] memories"
set reason [pack_macro_rows $block [list [$core xMin] [$core yMin] [$core xMax] [$core yMax]] $halo_x $halo_y \
  place_macro_row]
if {$reason ne {}} {
  error "macro rows: $reason of the core"
}
