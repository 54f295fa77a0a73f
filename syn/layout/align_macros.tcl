# The register files have their signal pins on M4, 24 nm wide, along one
# edge. Each macro is moved by less than one track so that its pins lie on M4
# tracks and midway between two M5 tracks. A via that the router drops on
# such a pin from an M5 track inside it reaches into the macro's own supply
# and blockage shapes, which no later pass can clear.
proc align_macro_pins {} {
  set block [ord::get_db_block]
  set tech [ord::get_db_tech]
  set m4 [lrange [[$block findTrackGrid [$tech findLayer M4]] getGridY] 0 1]
  set m5 [lrange [[$block findTrackGrid [$tech findLayer M5]] getGridX] 0 1]
  set m4_origin [lindex $m4 0]
  set m4_step [expr {[lindex $m4 1] - $m4_origin}]
  set m5_origin [lindex $m5 0]
  set m5_step [expr {[lindex $m5 1] - $m5_origin}]
  set core [$block getCoreArea]

  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {![$master isBlock]} {
      continue
    }

    # one signal pin gives the offsets of all of them
    set pin ""
    foreach iterm [$inst getITerms] {
      if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
        set pin [$iterm getBBox]
        break
      }
    }
    if {$pin eq ""} {
      continue
    }
    set pin_x [expr {([$pin xMin] + [$pin xMax]) / 2}]
    set pin_y [expr {([$pin yMin] + [$pin yMax]) / 2}]
    set dx [align_offset [expr {$pin_x - $m5_origin - $m5_step / 2}] $m5_step]
    set dy [align_offset [expr {$pin_y - $m4_origin}] $m4_step]

    # the shorter way, unless it leaves the core
    lassign [$inst getLocation] x y
    set box [$inst getBBox]
    set dx [shorter_shift $dx $m5_step [expr {[$box xMin] - [$core xMin]}] [expr {[$core xMax] - [$box xMax]}]]
    set dy [shorter_shift $dy $m4_step [expr {[$box yMin] - [$core yMin]}] [expr {[$core yMax] - [$box yMax]}]]

    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x - $dx}] [expr {$y - $dy}]
    $inst setPlacementStatus $status
    puts "aligned [$inst getName] by [expr {-$dx}] [expr {-$dy}] dbu"
  }
}

# remainder of offset over step, in 0 to step
proc align_offset {offset step} {
  return [expr {(($offset % $step) + $step) % $step}]
}

# a shift down by offset, or up by step less offset, within the room on each side
proc shorter_shift {offset step room_below room_above} {
  if {$offset == 0} {
    return 0
  }
  set up [expr {$offset - $step}]
  if {(2 * $offset > $step || $offset > $room_below) && -$up <= $room_above} {
    return $up
  }
  return $offset
}

align_macro_pins
