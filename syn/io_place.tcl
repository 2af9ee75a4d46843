# IO pins and a keep-out band along the pin edges

# The macros fill the lower left of the core up to macro_right, and a pin on
# the left edge, or on the top or bottom edge left of macro_right, could reach
# the logic only through the macro channels, which the macro pins already
# fill. A unit without macros uses all four edges.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macro_right 0.0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] == "BLOCK"} {
    set macro_right [expr {max($macro_right, [[$inst getBBox] xMax] / double($dbu))}]
  }
}
set pin_start [expr {$macro_right > 0 ? int($macro_right + 40.0) : 0}]

# A unit has over two thousand ports. Packed on every track of one layer
# next to their logic, they left no free track for a jog or via, and the
# detailed router of ura_rty stalled on shorts beside the right edge. The pins
# are therefore placed on two layers per edge (pnr.mk), at the widest spacing
# that leaves about a quarter of the slots free, so that they spread along
# the free edges. The spacing is never under two tracks.
set die [$block getDieArea]
set die_width [expr {[$die dx] / double($dbu)}]
set die_height [expr {[$die dy] / double($dbu)}]
if {$macro_right > 0} {
  set vertical_edges $die_height
  set horizontal_edges [expr {2.0 * ($die_width - $pin_start)}]
} else {
  set vertical_edges [expr {2.0 * $die_height}]
  set horizontal_edges [expr {2.0 * $die_width}]
}
set tracks [expr {2.0 * ($vertical_edges / 0.48 + $horizontal_edges / 0.42)}]
set pin_count [llength [$block getBTerms]]
set spacing [expr {max(2, min(4, int($tracks / (1.3 * $pin_count))))}]

set ::ura_pin_spacing $spacing
set ::ura_pin_exclusions {}
if {$macro_right > 0} {
  set ::ura_pin_exclusions [list -exclude left:* -exclude bottom:0-$pin_start \
    -exclude top:0-$pin_start]
}

# A spacing the placer finds too wide is retried one track narrower
if {[info commands ura_place_pins] == ""} {
  rename place_pins ura_place_pins
  proc place_pins {args} {
    for {set spacing $::ura_pin_spacing} {$spacing > 2} {incr spacing -1} {
      if {![catch {ura_place_pins {*}$args {*}$::ura_pin_exclusions \
        -min_distance $spacing -min_distance_in_tracks} message]} {
        puts "IO pins placed $spacing tracks apart"
        return
      }
      puts "IO pins do not fit $spacing tracks apart: $message"
    }
    ura_place_pins {*}$args {*}$::ura_pin_exclusions -min_distance 2 -min_distance_in_tracks
    puts "IO pins placed 2 tracks apart"
  }
}

# Keep-out band
# Standard cells stay out of a band along every pin edge, so the pin wires
# can fan out and change layer there before they meet the port buffers.
set band 20.0
set core [$block getCoreArea]
set x0 [expr {[$core xMin] / double($dbu)}]
set y0 [expr {[$core yMin] / double($dbu)}]
set x1 [expr {[$core xMax] / double($dbu)}]
set y1 [expr {[$core yMax] / double($dbu)}]
set band_start [expr {max($x0, double($pin_start))}]
create_blockage -region [list [expr {$x1 - $band}] $y0 $x1 $y1]
create_blockage -region [list $band_start $y0 $x1 [expr {$y0 + $band}]]
create_blockage -region [list $band_start [expr {$y1 - $band}] $x1 $y1]
if {$macro_right == 0} {
  create_blockage -region [list $x0 $y0 [expr {$x0 + $band}] $y1]
}
