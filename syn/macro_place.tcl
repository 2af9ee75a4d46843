# SRAM macros in columns from the lower left corner of the core

# Every macro has all its signal pins along its lower edge, and nothing routes
# across a macro below Metal5, so the pins escape through the channel under
# each macro. The macros are first packed into columns with at least
# min_gap per channel, and then the spare height of each column is shared out
# between its channels.
set min_gap 40.0
set max_gap 120.0
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_x [expr {[$core xMin] / double($dbu)}]
set core_y [expr {[$core yMin] / double($dbu)}]
set core_height [expr {[$core dy] / double($dbu)}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] == "BLOCK"} {
    lappend macros [list [$inst getName] $inst]
  }
}

# Columns
set columns {}
set column {}
set used 0.0
foreach entry [lsort -index 0 -dictionary $macros] {
  set inst [lindex $entry 1]
  set height [expr {[[$inst getMaster] getHeight] / double($dbu)}]
  if {[llength $column] > 0 && $used + $min_gap + $height > $core_height - $min_gap} {
    lappend columns $column
    set column {}
    set used 0.0
  }
  lappend column $inst
  set used [expr {$used + $min_gap + $height}]
}
if {[llength $column] > 0} {
  lappend columns $column
}

# Placement, one column at a time
set x $core_x
foreach column $columns {
  set heights 0.0
  set width 0.0
  foreach inst $column {
    set master [$inst getMaster]
    set heights [expr {$heights + [$master getHeight] / double($dbu)}]
    set width [expr {max($width, [$master getWidth] / double($dbu))}]
  }
  set gap [expr {($core_height - $heights) / ([llength $column] + 1)}]
  set gap [expr {min($max_gap, max($min_gap, $gap))}]
  set y $core_y
  foreach inst $column {
    set y [expr {$y + $gap}]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
    set y [expr {$y + [[$inst getMaster] getHeight] / double($dbu)}]
  }
  set x [expr {$x + $width + $min_gap}]
}
