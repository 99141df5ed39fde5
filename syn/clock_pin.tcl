# the clock pin goes in the middle of the bottom edge with free tracks on both sides, because
# with pins one track apart the clock wire broke the M5 spacing to its neighbours
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set clock_x [expr {round(([[$block getDieArea] xMax] / 2.0) / $micron * 1000.0) / 1000.0}]
place_pin -pin_name clk_i -layer $::env(IO_PLACER_V) -location [list $clock_x 0] -force_to_die_boundary
append ::env(PLACE_PINS_ARGS) " -exclude bottom:[expr {$clock_x - 0.5}]-[expr {$clock_x + 0.5}]"
