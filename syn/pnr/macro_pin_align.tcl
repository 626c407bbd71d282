# Align register-file macro pins between M5 tracks

# The register-file macros have pins of one M4 track on their edge and supply
# bars of their own one spacing inside it. A via dropped from M5 onto such a
# pin reaches the supply bars unless its M5 track lies just outside the macro,
# and the router then leaves spacing, end-of-line and short violations there.
# Move each such macro by half a track pitch at most (a pitch and a half at
# the core edge), so that its pin centers lie halfway between two M5 tracks,
# which puts a track half a wire width outside its edge.
proc align_macro_pins { } {
  set block [ord::get_db_block]
  set tech [ord::get_db_tech]
  set m4 [$tech findLayer M4]
  set grid [$block findTrackGrid [$tech findLayer M5]]
  lassign [$grid getGridPatternX 0] origin count step
  set core [$block getCoreArea]
  set moved 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { ![$master isBlock] } {
      continue
    }

    # Take only macros whose M4 obstruction leaves the pin edge open
    set obs_edge ""
    foreach box [$master getObstructions] {
      if { [$box getTechLayer] ne "" && [[$box getTechLayer] getName] eq "M4" } {
        if { $obs_edge eq "" || [$box xMin] < $obs_edge } {
          set obs_edge [$box xMin]
        }
      }
    }
    if { $obs_edge eq "" || $obs_edge == 0 } {
      continue
    }

    # Find the center of a signal pin
    set center ""
    foreach iterm [$inst getITerms] {
      if { [[$iterm getMTerm] getSigType] in {POWER GROUND} } {
        continue
      }
      set box [$iterm getBBox]
      set center [expr { ([$box xMin] + [$box xMax]) / 2 }]
      break
    }
    if { $center eq "" } {
      continue
    }

    # Move by the least amount that sets the center halfway between tracks, the
    # other way at the core edge
    set delta [expr { $step / 2 - (($center - $origin) % $step) }]
    if { $delta > $step / 2 } {
      set delta [expr { $delta - $step }]
    }
    if { $delta <= -$step / 2 } {
      set delta [expr { $delta + $step }]
    }
    set bbox [$inst getBBox]
    if { [$bbox xMin] + $delta < [$core xMin] || [$bbox xMax] + $delta > [$core xMax] } {
      set delta [expr { $delta > 0 ? $delta - $step : $delta + $step }]
    }
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr { $x + $delta }] $y
    $inst setPlacementStatus $status
    incr moved
  }
  puts "Aligned the pins of $moved macros between M5 tracks"
}

align_macro_pins
