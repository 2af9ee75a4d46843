# Worst data path and worst rst_n check at one corner, for sta.tcl and
# pnr_corners.tcl

# Without -sort_by_slack the paths come in path group order, asynchronous
# group first, so the first path is a RESET_B check and not the worst data
# path. We take the worst path of every group, sorted, and split them by
# endpoint: data and macro pins, or the recovery (max) and removal (min)
# checks at the RESET_B pins.
proc worst_paths {delay corner} {
  set worst [dict create]
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
                      -endpoint_path_count 1 -sort_by_slack] {
    set kind data
    if {[regexp {/RESET_B$} [get_full_name [get_property $path_end endpoint]]]} {
      set kind reset
    }
    if {![dict exists $worst $kind]} {
      dict set worst $kind $path_end
    }
  }
  return $worst
}
