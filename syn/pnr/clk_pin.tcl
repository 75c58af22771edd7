# CLOCK PIN
# With pins on every track, the router left M5 spacing violations between
# clk and the pin on the next track at the die edge. clk is placed first, in
# the middle of the bottom edge, and the other pins keep 0.5 um away from it.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set layer [[ord::get_db_tech] findLayer $::env(IO_PLACER_V)]
set width [expr {double([$layer getWidth]) / $dbu}]
set x [expr {double([$die xMin] + [$die xMax]) / 2 / $dbu}]
set y [expr {double([$die yMin]) / $dbu}]
set gap 0.5

place_pin -pin_name clk -layer $::env(IO_PLACER_V) -location [list $x $y] \
  -pin_size [list $width [expr {3.5 * $width}]] -force_to_die_boundary
set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] \
  -exclude bottom:[format %.3f [expr {$x - $gap}]]-[format %.3f [expr {$x + $gap}]]]
