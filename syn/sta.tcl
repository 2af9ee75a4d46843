# Pre-placement timing of the synthesized top or unit: ideal clock, no wire load

set results $::env(URA_RESULTS)
set reports $::env(URA_REPORTS)
set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
set top $::env(DESIGN_NAME)
set units {ports vc fmt prs itg rty lan}
if {$top != "ura_top"} {
  set units [list [string range $top 4 end]]
}

# Libraries, netlist and constraints
define_corners slow fast
read_liberty -corner slow $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $platform/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
foreach lib $::env(ADDITIONAL_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(ADDITIONAL_FAST_LIBS) {
  read_liberty -corner fast $lib
}
read_db $results/1_synth.odb
read_sdc $::env(SDC_FILE)
source $platform/setRC.tcl
source [file join [file dirname [info script]] worst_paths.tcl]

proc unit_of {name} {
  global top units
  if {$top != "ura_top" && ![regexp {^[^/]+$} $name]} {
    return $units
  }
  if {[regexp {^u_([a-z]+)/} $name -> unit]} {
    return $unit
  }
  return "io"
}

# Register name as written in the RTL, without the Yosys cell suffix
proc signal_of {name} {
  regsub {\$_[A-Z0-9_]+_(/[A-Z_]+)?$} $name {} name
  regsub {/[A-Z_0-9]+$} $name {} name
  return $name
}

proc format_ns {value} {
  return [format "%.3f" $value]
}

# Cells along a path, less the launching register, with and without buffers
proc path_depth {path_end} {
  set cells 0
  set levels 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port] || [get_property $pin direction] != "output"} {
      continue
    }
    incr cells
    set ref [get_property [get_cells -of_objects $pin] ref_name]
    if {![regexp {^sg13g2_(buf|dlygate)} $ref]} {
      incr levels
    }
  }
  if {![get_property [get_property $path_end startpoint] is_port]} {
    incr cells -1
    incr levels -1
  }
  return [list $cells $levels]
}

# Setup at the slow corner by capturing unit, and the ten worst data paths
# (one per register bus). The recovery check of rst_n is listed on its own.
proc report_setup {tag out} {
  global units reports
  set path_ends [find_timing_paths -path_delay max -corner slow -group_path_count 1000000 \
    -endpoint_path_count 1 -sort_by_slack]

  foreach unit [concat $units io] {
    set worst($unit) ""
    set failing($unit) 0
    set tns($unit) 0.0
    set endpoints($unit) 0
  }
  set worst_async ""
  set worst_ends {}
  set seen {}
  foreach path_end $path_ends {
    set end_name [get_full_name [get_property $path_end endpoint]]
    set slack [get_property $path_end slack]
    if {[regexp {/RESET_B$} $end_name]} {
      if {$worst_async == "" || $slack < $worst_async} {
        set worst_async $slack
      }
      continue
    }
    set unit [unit_of $end_name]
    incr endpoints($unit)
    if {$worst($unit) == "" || $slack < $worst($unit)} {
      set worst($unit) $slack
    }
    if {$slack < 0} {
      incr failing($unit)
      set tns($unit) [expr {$tns($unit) + $slack}]
    }
    set key [regsub -all {\[[0-9]+\]} [signal_of $end_name] {}]
    if {[llength $worst_ends] < 10 && [lsearch -exact $seen $key] < 0} {
      lappend seen $key
      lappend worst_ends $path_end
    }
  }

  puts $out "== $tag: setup at the slow corner by capturing unit"
  puts $out [format "%-6s %10s %10s %10s %12s" unit endpoints wns_ns failing tns_ns]
  foreach unit [concat $units io] {
    if {$worst($unit) != ""} {
      puts $out [format "%-6s %10d %10s %10d %12s" $unit $endpoints($unit) \
        [format_ns $worst($unit)] $failing($unit) [format_ns $tns($unit)]]
    }
  }
  if {$worst_async != ""} {
    puts $out "worst rst_n recovery slack: [format_ns $worst_async] ns"
  }
  puts $out ""
  puts $out "== $tag: ten worst data paths, slow corner"
  puts $out [format "%-4s %9s %6s %6s  %s" rank slack_ns cells levels "start -> end"]
  set detail [open $reports/sta_${tag}_paths.txt w]
  set rank 0
  foreach path_end $worst_ends {
    incr rank
    lassign [path_depth $path_end] cells levels
    set start [signal_of [get_full_name [get_property $path_end startpoint]]]
    set end [signal_of [get_full_name [get_property $path_end endpoint]]]
    set slack [format_ns [get_property $path_end slack]]
    puts $out [format "%-4d %9s %6d %6d  %s -> %s" $rank $slack $cells $levels $start $end]
    puts $detail "$rank slack $slack cells $cells levels $levels"
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      set arrival [format_ns [get_property $point arrival]]
      puts $detail [format "  %9s  %s" $arrival [get_full_name $pin]]
    }
    puts $detail ""
  }
  close $detail
  puts $out ""
}

proc report_hold {tag out} {
  dict for {kind path_end} [worst_paths min fast] {
    set pin [get_full_name [get_property $path_end endpoint]]
    if {$kind == "reset"} {
      set kind "rst_n removal"
    }
    puts $out "== $tag: worst hold slack at the fast corner, $kind: [format_ns [get_property $path_end slack]] ns at $pin"
  }
  puts $out ""
}

proc report_all {tag out} {
  global reports
  report_checks -path_delay max -corner slow -group_path_count 10 -fields {fanout cap slew} \
    -digits 3 > $reports/sta_${tag}_setup_slow.rpt
  report_checks -path_delay min -corner fast -group_path_count 10 -fields {fanout cap slew} \
    -digits 3 > $reports/sta_${tag}_hold_fast.rpt
  report_setup $tag $out
  report_inputs $tag $out
  report_hold $tag $out
}

# Worst path from each input port bus, slow corner. The SDC gives every input
# 30% of the period, so a bus whose path runs deep here is one the PHY or host
# timing eats into.
proc report_inputs {tag out} {
  set buses [dict create]
  foreach port [get_ports -filter "direction == input"] {
    set bus [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
    if {$bus != "clk" && $bus != "rst_n"} {
      dict lappend buses $bus $port
    }
  }
  puts $out "== $tag: worst path from each input bus, slow corner"
  puts $out [format "%-28s %9s %6s %6s  %s" input slack_ns cells levels end]
  foreach bus [lsort [dict keys $buses]] {
    set path_end [lindex [find_timing_paths -from [dict get $buses $bus] -path_delay max \
      -corner slow -group_path_count 1] 0]
    if {$path_end == ""} {
      puts $out [format "%-28s %9s" $bus unconstrained]
      continue
    }
    lassign [path_depth $path_end] cells levels
    puts $out [format "%-28s %9s %6d %6d  %s" $bus [format_ns [get_property $path_end slack]] \
      $cells $levels [signal_of [get_full_name [get_property $path_end endpoint]]]]
  }
  puts $out ""
}

set summary [open $reports/sta_summary.txt w]

# Cells, area, registers and SRAM macros per unit from the synthesis statistics
set stat [open $reports/synth_stat.txt r]
set module ""
foreach line [split [read $stat] "\n"] {
  if {[regexp {^=== (.+) ===} $line -> module]} {
    set module [lindex $module 0]
    set flops($module) 0
    set macros($module) 0
  } elseif {[regexp {^\s+([0-9]+)\s+(\S+)\s+cells$} $line -> count area]} {
    set cells($module) $count
    set areas($module) $area
  } elseif {[regexp {^\s+([0-9]+)\s+\S+\s+sg13g2_(sdf|df)} $line -> count]} {
    incr flops($module) $count
  } elseif {[regexp {^\s+([0-9]+)\s+\S+\s+RM_IHPSG13} $line -> count]} {
    incr macros($module) $count
  }
}
close $stat
puts $summary "== cells and area per unit, typical library"
puts $summary [format "%-10s %8s %10s %8s %7s" module cells area_um2 flops macros]
foreach module [concat [lmap unit $units {string cat ura_ $unit}] design] {
  if {[info exists cells($module)]} {
    puts $summary [format "%-10s %8d %10.0f %8d %7d" $module $cells($module) $areas($module) \
      $flops($module) $macros($module)]
  }
}
puts $summary ""

# As synthesized, so register outputs with a large fanout are unbuffered
report_all synthesized $summary
report_check_types -max_slew -max_capacitance -max_fanout -violators > $reports/sta_drv.rpt

# Buffer high-fanout nets as the placer's first repair would, without sizing
# for timing, and time again. This is the estimate the units should meet.
set_max_fanout 16 [current_design]
repair_design -pre_placement
report_all buffered $summary

close $summary
