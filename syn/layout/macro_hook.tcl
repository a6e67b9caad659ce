# Macro clean-up after macro placement

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set core [$block getCoreArea]
set ring [ord::microns_to_dbu $::env(MACRO_DENSITY_RING)]
set pin_inset [ord::microns_to_dbu 0.012]

# Pin column on an M5 track. The macro pins are M4 squares on one edge, no
# wider than the wire, so a via can only land on one where an M5 track
# crosses its middle. The placer aligns the pins to the M4 tracks only, so
# each macro moves by less than one M5 pitch to the nearest such place.
set m5_grid [$block findTrackGrid [$tech findLayer M5]]
set m5_tracks [$m5_grid getGridX]
set m5_origin [lindex $m5_tracks 0]
set m5_pitch [expr {[lindex $m5_tracks 1] - $m5_origin}]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  if {[$inst getOrient] in {R0 MX}} {
    set pin_x [expr {[$box xMin] + $pin_inset}]
  } else {
    set pin_x [expr {[$box xMax] - $pin_inset}]
  }
  set shift [expr {($pin_x - $m5_origin) % $m5_pitch}]
  if {$shift == 0} {
    continue
  }
  if {[$box xMin] - $shift < [$core xMin]} {
    set shift [expr {$shift - $m5_pitch}]
  }
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x - $shift}] $y
  $inst setPlacementStatus $status
}

# Partial placement blockages in a ring around each macro, so that the cells
# beside the macro pins leave the router tracks to reach them. They are soft,
# because the taps and end caps that the flow puts beside the macros later
# must still pass the placement check.
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set x1 [expr {max([$box xMin] - $ring, [$core xMin])}]
  set y1 [expr {max([$box yMin] - $ring, [$core yMin])}]
  set x2 [expr {min([$box xMax] + $ring, [$core xMax])}]
  set y2 [expr {min([$box yMax] + $ring, [$core yMax])}]
  set blockage [odb::dbBlockage_create $block $x1 $y1 $x2 $y2]
  $blockage setSoft
  $blockage setMaxDensity $::env(MACRO_DENSITY_MAX)
}
