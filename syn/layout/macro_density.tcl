# Partial placement blockages in a ring around each placed macro, so that the
# cells beside the macro pins leave the router tracks to reach them. They are
# soft, because the taps and end caps that the flow puts beside the macros
# later must still pass the placement check.

set block [ord::get_db_block]
set ring [ord::microns_to_dbu $::env(MACRO_DENSITY_RING)]
set core [$block getCoreArea]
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
