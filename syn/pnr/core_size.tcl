# Core size for the macro rows

source [file join [file dirname [info script]] macro_rows.tcl]

# Work out the core box (DBU) that initialize_floorplan -utilization makes for the
# design as loaded: a core of the cell and macro area over the utilization, at the
# aspect ratio, inside the margins, the die snapped to the manufacturing grid, the
# lower left corner snapped up to the site and the rows cut to whole sites
proc utilization_core {block site utilization aspect_ratio margins} {
  set tech [[$block getDataBase] getTech]
  lassign $margins bottom top left right

  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr {$area + double([$master getWidth]) * [$master getHeight]}]
  }
  set width [expr {int(sqrt($area / ($utilization / 100.0) / $aspect_ratio))}]
  set height [expr {round($width * $aspect_ratio)}]

  set die_x1 [expr {$left + $width + $right}]
  set die_y1 [expr {$bottom + $height + $top}]
  if {[$tech hasManufacturingGrid]} {
    set grid [$tech getManufacturingGrid]
    set die_x1 [expr {round($die_x1 / double($grid)) * $grid}]
    set die_y1 [expr {round($die_y1 / double($grid)) * $grid}]
  }

  set site_x [$site getWidth]
  set site_y [$site getHeight]
  set x0 [expr {int(ceil($left / double($site_x))) * $site_x}]
  set y0 [expr {int(ceil($bottom / double($site_y))) * $site_y}]
  set x1 [expr {$x0 + ($die_x1 - $right - $x0) / $site_x * $site_x}]
  set y1 [expr {$y0 + ($die_y1 - $top - $y0) / $site_y * $site_y}]
  return [list $x0 $y0 $x1 $y1]
}

# Stand in for place_macro, which snaps each corner to the tracks of the macros' pin
# layers. Move it up and right by a whole pitch, so that a packing that fits here also
# fits after the snap. A larger snap would still be stopped by macro_place.tcl.
proc shifted_corner {shift inst x y} {
  return [list [expr {$x + $shift}] [expr {$y + $shift}]]
}

# Take the widest track pitch of the layers that carry macro pins
proc macro_pin_pitch {block} {
  set pitch 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {![$master isBlock]} {
      continue
    }
    foreach mterm [$master getMTerms] {
      foreach mpin [$mterm getMPins] {
        foreach box [$mpin getGeometry] {
          set layer [$box getTechLayer]
          if {$layer ne {NULL} && [$layer getType] eq {ROUTING}} {
            set pitch [expr {max($pitch, [$layer getPitchX], [$layer getPitchY])}]
          }
        }
      }
    }
  }
  return $pitch
}

proc size_core_for_macro_rows {} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set asked $::env(CORE_UTILIZATION)
  set step $::env(MACRO_FIT_UTILIZATION_STEP)
  set lowest $::env(MACRO_FIT_UTILIZATION_MIN)

  # Leave a unit without macros alone
  if {[dict size [macro_row_groups $block]] == 0} {
    puts "core size: utilization $asked% asked and used, no macros"
    return
  }

  # Read the floorplan settings
  set site {}
  foreach lib [[$block getDataBase] getLibs] {
    set site [$lib findSite $::env(PLACE_SITE)]
    if {$site ne {NULL}} {
      break
    }
  }
  if {$site eq {} || $site eq {NULL}} {
    error "core size: site $::env(PLACE_SITE) not found"
  }
  set margins $::env(CORE_MARGIN)
  if {[llength $margins] == 1} {
    set margins [lrepeat 4 $margins]
  }
  set margins [lmap margin $margins {expr {round($margin * $dbu)}}]
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set shift [macro_pin_pitch $block]

  # Lower the utilization step by step until the rows fit
  set first_reason {}
  for {set index 0} {$index == 0 || $asked - $index * $step >= $lowest} {incr index} {
    set utilization [expr {$asked - $index * $step}]
    set core [utilization_core $block $site $utilization $::env(CORE_ASPECT_RATIO) $margins]
    set reason [pack_macro_rows $block $core $halo_x $halo_y [list shifted_corner $shift]]
    lassign $core x0 y0 x1 y1
    set size [format "%.3f x %.3f um" [expr {double($x1 - $x0) / $dbu}] [expr {double($y1 - $y0) / $dbu}]]
    if {$index == 0} {
      set first_reason "$reason of the $size core"
    }
    if {$reason eq {}} {
      break
    }
  }
  if {$reason ne {}} {
    error "core size: the macro rows fit no core from $asked% down to $lowest% utilization, at $asked%\
      $first_reason, and at $utilization% $reason of the $size core"
  }

  # Keep the asked utilization wherever the rows fit with it
  if {$index == 0} {
    puts "core size: utilization $asked% asked and used, the macro rows fit the $size core"
  } else {
    set ::env(CORE_UTILIZATION) $utilization
    puts "core size: utilization $asked% asked, $utilization% used, because at $asked% $first_reason, and at $utilization% the rows fit the $size core"
  }
}

size_core_for_macro_rows
