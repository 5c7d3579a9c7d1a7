# Two rows of four macros around a band of logic. Each pair of macros faces
# a channel with its pins, the read outputs of both rows lie next to the
# band, and the backs of the middle macros abut.
set width 16.72
set height 84.0
set channel 28.0
set left 1.08
set bottom 1.08
set top 133.92

set columns [list \
  [list MY $left] \
  [list R0 [expr { $left + $width + $channel }]] \
  [list MY [expr { $left + 2 * $width + $channel }]] \
  [list R0 [expr { $left + 3 * $width + 2 * $channel }]]]

# the bottom row is flipped so that its read outputs face up
array set flipped {R0 MX MY R180}

foreach column $columns way_top {0 1 2 3} way_bottom {4 5 6 7} {
  lassign $column orientation x
  place_macro -macro_name "gen_way\\\[$way_top\\\].u_macro.gen_256x128.u_macro" \
    -location [list $x $top] -orientation $orientation
  place_macro -macro_name "gen_way\\\[$way_bottom\\\].u_macro.gen_256x128.u_macro" \
    -location [list $x $bottom] -orientation $flipped($orientation)
}
