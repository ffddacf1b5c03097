# Macros moved onto the via tracks above their pin columns, after macro placement
# The register-file macros have a column of M4 pins on one side edge and their M4 rails 24 nm
# further in. A via to M5 dropped on a pin reaches 23 nm either side of its track, so its M4
# end passes the pins and breaks spacing and end-of-line rules against the rails unless the
# track lies on the pins' outer edge. There the vias of a whole column would share one M5
# track, and the wires that jog round them break the same rules. Each macro is therefore moved
# by under half a track pitch so that a track lies on the outer edge of its pins, and that one
# track is blocked over the column, so that every pin is entered along M4 from outside.

set block [ord::get_db_block]
set tech [ord::get_db_tech]

# PIN LAYER
proc pin_layer_of { inst } {
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] ne "SIGNAL" } {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        return [$box getTechLayer]
      }
    }
  }
  return NULL
}

# SNAP EACH MACRO
set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros $inst
  }
}
set moved 0
set blocked 0
foreach inst $macros {
  set layer [pin_layer_of $inst]
  if { $layer eq "NULL" || [$layer getDirection] ne "HORIZONTAL" } {
    puts "macro_pin_grid: [$inst getName] left as placed (no horizontal pin layer)"
    continue
  }
  set above [$tech findRoutingLayer [expr { [$layer getRoutingLevel] + 1 }]]
  set tracks [$block findTrackGrid $above]
  if { $tracks eq "NULL" } {
    puts "macro_pin_grid: [$inst getName] left as placed (no tracks on [$above getName])"
    continue
  }
  set grid_x [$tracks getGridX]
  set pitch [expr { [lindex $grid_x 1] - [lindex $grid_x 0] }]
  set origin [lindex $grid_x 0]

  # Pin column and its outer edge
  set box [$inst getBBox]
  set left 0
  set right 0
  set bottom ""
  set top ""
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] ne "SIGNAL" } {
      continue
    }
    set pin [$iterm getBBox]
    if { [$pin xMin] == [$box xMin] } {
      incr left
    } elseif { [$pin xMax] == [$box xMax] } {
      incr right
    } else {
      continue
    }
    if { $bottom eq "" || [$pin yMin] < $bottom } {
      set bottom [$pin yMin]
    }
    if { $top eq "" || [$pin yMax] > $top } {
      set top [$pin yMax]
    }
  }
  if { ($left == 0) == ($right == 0) } {
    puts "macro_pin_grid: [$inst getName] left as placed\
      ($left pins at the left edge, $right at the right)"
    continue
  }
  set edge [expr { $left > 0 ? [$box xMin] : [$box xMax] }]

  # Shift that puts the nearest track on the edge, under half a pitch either way
  set offset [expr { ($edge - $origin) % $pitch }]
  set shift [expr { $offset > $pitch / 2 ? $pitch - $offset : -$offset }]
  set clash 0
  foreach other $macros {
    if { $other ne $inst } {
      set obox [$other getBBox]
      if { [$box xMin] + $shift < [$obox xMax] && [$box xMax] + $shift > [$obox xMin]
           && [$box yMin] < [$obox yMax] && [$box yMax] > [$obox yMin] } {
        set clash 1
      }
    }
  }
  if { $clash } {
    puts "macro_pin_grid: [$inst getName] left as placed (a move would touch another macro)"
    continue
  }
  if { $shift != 0 } {
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr { $x + $shift }] $y
    $inst setPlacementStatus $status
    incr moved
  }

  # One track wide, so that wires on the tracks beside it keep the plain spacing
  set track [expr { $edge + $shift }]
  set half_width [expr { [$above getWidth] / 2 }]
  odb::dbObstruction_create $block $above [expr { $track - $half_width }] $bottom \
    [expr { $track + $half_width }] $top
  incr blocked
}
puts "macro_pin_grid: $moved macros moved, $blocked pin columns blocked on the track above"
