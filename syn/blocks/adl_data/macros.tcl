# Two rows of four macros around a band of logic. Each pair of macros faces
# a channel with its pins, and the backs of the middle macros abut. The rows
# are turned so that the clock, address and enable pins of every macro lie
# next to the band, which keeps the clock tree short.
set width 16.72
set channel 28.0
set left 1.08

# rows on the 48 nm grid of the M4 tracks, on which the pins then lie
set bottom 1.152
set top 153.144

set columns [list \
  [list MY $left] \
  [list R0 [expr { $left + $width + $channel }]] \
  [list MY [expr { $left + 2 * $width + $channel }]] \
  [list R0 [expr { $left + 3 * $width + 2 * $channel }]]]

# the top row is flipped so that its clock pins face down
array set flipped {R0 MX MY R180}

# Synthesis selects the read data of ways 0 to 3 and of ways 4 to 7 apart
# and joins the two at the end, so each group faces one channel and only the
# last selection crosses the band.
foreach column $columns way_top {0 1 4 5} way_bottom {2 3 6 7} {
  lassign $column orientation x
  place_macro -macro_name "gen_way\\\[$way_top\\\].u_macro.gen_256x128.u_macro" \
    -location [list $x $top] -orientation $flipped($orientation)
  place_macro -macro_name "gen_way\\\[$way_bottom\\\].u_macro.gen_256x128.u_macro" \
    -location [list $x $bottom] -orientation $orientation
}
