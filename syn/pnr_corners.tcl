# Per-corner slack and routing completeness after the final extraction, for
# syn/pnr_report.py

set out [open $::env(REPORTS_DIR)/6_corners.rpt w]

foreach name $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -corner $name -group_path_count 1] 0]
    if {$path == ""} {
      error "no $check path at corner $name"
    }
    puts $out [format "%s %s worst_slack_ns %.3f" $name $check [get_property $path slack]]
  }
}

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"

# Standard cells without fill and decap cells, which carry no logic
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getType] != "BLOCK" && ![$master isFiller]
      && ![regexp {^sg13g2_(fill|decap)} [$master getName]]} {
    incr cells
  }
}
puts $out "logic_cells $cells"
close $out
