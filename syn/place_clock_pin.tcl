# Sourced before pin placement. Clock tree synthesis routes the clock's root
# net, from the clk pin to the first buffer, with a non-default rule of twice
# the spacing of M4 and M5. With pins allowed on every track, a pin on the
# next track then sits closer to the clock wire than that rule allows, and the
# router cannot move fixed pins. So clk is fixed at the middle of the bottom
# edge on M5, and no other pin may sit within clock_pin_keepout microns (about
# four tracks) of it.
set clock_pin_keepout 0.2
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set die [$block getDieArea]
set clock_x [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set clock_y [expr {[$die yMin] / double($dbu)}]
# M5's wire width, and the length that place_pins gives the other M5 pins
set pin_width [expr {[[[ord::get_db_tech] findLayer M5] getWidth] / double($dbu)}]
set pin_length 0.084
place_pin -pin_name clk -layer M5 -location [list $clock_x $clock_y] \
  -pin_size [list $pin_width $pin_length] -force_to_die_boundary
set edge_start [expr {$clock_x - $clock_pin_keepout - [$die xMin] / double($dbu)}]
set edge_end [expr {$clock_x + $clock_pin_keepout - [$die xMin] / double($dbu)}]
append ::env(PLACE_PINS_ARGS) " -exclude bottom:$edge_start-$edge_end"
