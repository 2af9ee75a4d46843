# IO pins of a unit with SRAMs stay off the edges beside the macro columns

# The macros fill the lower left of the core up to macro_right, and a pin on
# the left edge, or on the top or bottom edge left of macro_right, could reach
# the logic only through the macro channels, which the macro pins already
# fill. Pins are placed at single-track spacing so that they fit on the rest.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macro_right 0.0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] == "BLOCK"} {
    set macro_right [expr {max($macro_right, [[$inst getBBox] xMax] / double($dbu))}]
  }
}

if {$macro_right > 0 && [info commands ura_place_pins] == ""} {
  set ::ura_pin_exclusions [list -exclude left:* \
    -exclude bottom:0-[expr {int($macro_right + 40.0)}] \
    -exclude top:0-[expr {int($macro_right + 40.0)}] \
    -min_distance 1 -min_distance_in_tracks]
  rename place_pins ura_place_pins
  proc place_pins {args} {
    ura_place_pins {*}$args {*}$::ura_pin_exclusions
  }
}
