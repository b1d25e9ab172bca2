# Macro pin access, run after macro placement (POST_MACRO_PLACE_TCL)
#
# The register-file macros have their M4 pins on one edge, 24 nm wide, with
# the macro's M4 supply rails starting 24 nm further in. A via dropped on such
# a pin only clears the rail ends when its centre lies just outside the edge,
# so we shift each macro by less than a track so that an M5 track (and where
# possible an M3 track) falls there, and so that every pin sits on an M4 track.

namespace eval macro_pin_access {
  # Distance in nm from the pin edge out to the via centre that keeps the
  # via's M4 enclosure on the pin and clear of the rail ends
  variable upper_window {4 18}
  variable lower_window {1 15}
  variable reach 72
}

# Origin and step of the first track pattern of a layer
proc macro_pin_access::pattern { layer_name direction } {
  set block [ord::get_db_block]
  set layer [[[ord::get_db] getTech] findLayer $layer_name]
  set grid [$block findTrackGrid $layer]
  if { $direction == "x" } {
    lassign [$grid getGridPatternX 0] origin count step
  } else {
    lassign [$grid getGridPatternY 0] origin count step
  }
  return [list $origin $step]
}

# Outward distance from an edge to the nearest track beyond it
proc macro_pin_access::outward { edge pattern side } {
  lassign $pattern origin step
  if { $side == "left" } {
    return [expr { ($edge - $origin) % $step }]
  }
  return [expr { ($origin - $edge) % $step }]
}

# Signal pin edge of a macro: left, right or none (pins on several edges)
proc macro_pin_access::pin_side { inst } {
  set box [$inst getBBox]
  set sides {}
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] != "SIGNAL" } {
      continue
    }
    set pin [$iterm getBBox]
    if { [$pin xMin] == [$box xMin] } {
      dict set sides left 1
    } elseif { [$pin xMax] == [$box xMax] } {
      dict set sides right 1
    } else {
      dict set sides other 1
    }
  }
  if { [dict size $sides] != 1 } {
    return none
  }
  return [lindex [dict keys $sides] 0]
}

# First signal pin centre in y, to put the pins on M4 tracks
proc macro_pin_access::pin_centre_y { inst } {
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] == "SIGNAL" } {
      set pin [$iterm getBBox]
      return [expr { ([$pin yMin] + [$pin yMax]) / 2 }]
    }
  }
  return 0
}

proc macro_pin_access::margin { value window } {
  lassign $window low high
  return [expr { min($value - $low, $high - $value) }]
}

# Shift that puts the via centres deepest inside both windows, the smallest
# of equal ones. Both track patterns repeat within twice the reach.
proc macro_pin_access::shift_x { edge side } {
  variable upper_window
  variable lower_window
  variable reach
  set upper [pattern M5 x]
  set lower [pattern M3 x]

  set best_shift 0
  set best_margin -1000
  for { set distance 0 } { $distance <= $reach } { incr distance } {
    foreach shift [list $distance [expr { -$distance }]] {
      set moved [expr { $edge + $shift }]
      set margin [expr { min([margin [outward $moved $upper $side] $upper_window], \
        [margin [outward $moved $lower $side] $lower_window]) }]
      if { $margin > $best_margin } {
        set best_margin $margin
        set best_shift $shift
      }
    }
  }
  return $best_shift
}

proc macro_pin_access::shift_y { centre } {
  lassign [pattern M4 y] origin step
  set offset [expr { ($centre - $origin) % $step }]
  if { $offset > $step / 2 } {
    return [expr { $step - $offset }]
  }
  return [expr { -$offset }]
}

proc macro_pin_access::run { } {
  set block [ord::get_db_block]
  set moved 0
  set skipped 0
  foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] } {
      continue
    }
    set side [pin_side $inst]
    if { $side == "none" } {
      incr skipped
      continue
    }
    set box [$inst getBBox]
    set edge [expr { $side == "left" ? [$box xMin] : [$box xMax] }]
    set dx [shift_x $edge $side]
    set dy [shift_y [pin_centre_y $inst]]
    if { $dx == 0 && $dy == 0 } {
      continue
    }
    set x [ord::dbu_to_microns [expr { [$box xMin] + $dx }]]
    set y [ord::dbu_to_microns [expr { [$box yMin] + $dy }]]
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    place_macro -macro_name [$inst getName] -location [list $x $y] \
      -orientation [$inst getOrient] -exact
    $inst setPlacementStatus $status
    incr moved
  }
  puts "macro_pin_access: $moved macros moved, $skipped with pins on several edges left alone"
}

macro_pin_access::run
