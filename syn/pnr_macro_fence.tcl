# MACRO FENCE
# The macro placer spreads RAM macros over the whole core by default, and the
# clock tree that is balanced to their clock pins then spans the die. The macros
# are therefore kept in a square fence at the centre of the core, of twice their
# area with halos, so that the placer still has room to turn their pins toward
# the logic.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    set width [expr { double([$master getWidth]) / $dbu + 2 * $halo_x }]
    set height [expr { double([$master getHeight]) / $dbu + 2 * $halo_y }]
    set macro_area [expr { $macro_area + $width * $height }]
  }
}

if { $macro_area > 0.0 } {
  set core_lx [expr { double([$core xMin]) / $dbu }]
  set core_ly [expr { double([$core yMin]) / $dbu }]
  set core_ux [expr { double([$core xMax]) / $dbu }]
  set core_uy [expr { double([$core yMax]) / $dbu }]
  set side [expr { sqrt(2.0 * $macro_area) }]
  set half_x [expr { min($side, $core_ux - $core_lx) / 2.0 }]
  set half_y [expr { min($side, $core_uy - $core_ly) / 2.0 }]
  set centre_x [expr { ($core_lx + $core_ux) / 2.0 }]
  set centre_y [expr { ($core_ly + $core_uy) / 2.0 }]
  set ::env(RTLMP_FENCE_LX) [format %.3f [expr { $centre_x - $half_x }]]
  set ::env(RTLMP_FENCE_LY) [format %.3f [expr { $centre_y - $half_y }]]
  set ::env(RTLMP_FENCE_UX) [format %.3f [expr { $centre_x + $half_x }]]
  set ::env(RTLMP_FENCE_UY) [format %.3f [expr { $centre_y + $half_y }]]
  puts "Macro fence $::env(RTLMP_FENCE_LX) $::env(RTLMP_FENCE_LY)\
    $::env(RTLMP_FENCE_UX) $::env(RTLMP_FENCE_UY) for $macro_area um2 of macros"
}
