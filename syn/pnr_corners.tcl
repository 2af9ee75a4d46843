# Per-corner slack and routing completeness after the final extraction, for
# syn/pnr_report.py

source [file join [file dirname [info script]] worst_paths.tcl]

set out [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Data paths and rst_n checks apart, each with its endpoint
foreach name $::env(CORNERS) {
  foreach {delay data_check reset_check} {max setup recovery min hold removal} {
    set worst [worst_paths $delay $name]
    foreach {kind check} [list data $data_check reset $reset_check] {
      if {![dict exists $worst $kind]} {
        error "no $check path at corner $name"
      }
      set path_end [dict get $worst $kind]
      puts $out [format "%s %s worst_slack_ns %.3f at %s" $name $check \
        [get_property $path_end slack] [get_full_name [get_property $path_end endpoint]]]
    }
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
