# SRAM macros in columns from the lower left corner of the core

# Every macro has its signal pins along its lower edge, so each one sits
# macro_gap above the next lower one, which leaves the channel for those pins.
# A column ends where the next macro would leave less than one gap below the
# top of the core, and the standard cells take the rest of the core.
set macro_gap 40.0
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_x [expr {[$core xMin] / double($dbu)}]
set core_y [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu) - $macro_gap}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] == "BLOCK"} {
    lappend macros [list [$inst getName] $inst]
  }
}

set x $core_x
set y $core_y
set column_width 0.0
foreach entry [lsort -index 0 -dictionary $macros] {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  if {$y > $core_y && $y + $macro_gap + $height > $core_top} {
    set x [expr {$x + $column_width + $macro_gap}]
    set y $core_y
    set column_width 0.0
  }
  place_macro -macro_name [$inst getName] -location [list $x [expr {$y + $macro_gap}]] \
    -orientation R0
  set y [expr {$y + $macro_gap + $height}]
  set column_width [expr {max($column_width, $width)}]
}
