# The router reaches some register-file pins with a via on the M5 track just
# inside the macro, and the M4 patch under that via then breaks the spacing to
# the macro's own supply bars and blockage, which no later pass clears. V4 is
# blocked on a strip along the macro side of the pins, so every via to a pin
# lands on the pin or outside the macro.
proc block_vias_behind_macro_pins {} {
  set block [ord::get_db_block]
  set cut [[ord::get_db_tech] findLayer V4]
  set depth [ord::microns_to_dbu 0.1]

  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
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

    set box [$inst getBBox]
    if {[$pin xMin] == [$box xMin]} {
      set x0 [$pin xMax]
      set x1 [expr {[$pin xMax] + $depth}]
    } else {
      set x0 [expr {[$pin xMin] - $depth}]
      set x1 [$pin xMin]
    }
    odb::dbObstruction_create $block $cut $x0 [$box yMin] $x1 [$box yMax]
  }
}

block_vias_behind_macro_pins
