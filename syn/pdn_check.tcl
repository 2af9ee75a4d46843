# Every supply shape and macro pin must reach the grid. Standard cells are not
# placed yet, so only the fixed macros are checked, and a miss stops the run.
foreach net {VDD VSS} {
  check_power_grid -net $net -floorplanning -error_file $::env(REPORTS_DIR)/2_pdn_$net.rpt
}
