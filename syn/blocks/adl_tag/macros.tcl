# The two tag copies are stacked at the left edge of the core with their pin
# edges facing right, towards the logic. The macros block M1 to M4, so a
# macro placed with its pins towards another macro, or with block ports
# behind it, leaves over a thousand pins to escape through a narrow channel
# or across its M5 alone.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set copy0 [$block findInst u_copy0.gen_64x256.u_macro]
set copy1 [$block findInst u_copy1.gen_64x256.u_macro]
set height [expr {double([[$copy0 getMaster] getHeight]) / $dbu}]
set gap [expr {2 * $halo_y}]
set x [expr {double([$core xMin]) / $dbu + $halo_x}]
set y [expr {(double([$core yMin] + [$core yMax]) / $dbu - 2 * $height - $gap) / 2}]

place_macro -macro_name [$copy0 getName] -location [list $x $y] -orientation MY
place_macro -macro_name [$copy1 getName] -location [list $x [expr {$y + $height + $gap}]] \
  -orientation MY
