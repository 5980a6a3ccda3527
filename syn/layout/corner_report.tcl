# worst and total negative slack of each check at each corner, for the table of results
# Data paths and the asynchronous clears (recovery and removal) are counted apart. A check with
# no path is written as none, which the table refuses.
proc npl_slacks {corner delay} {
  set worst [dict create data none async none]
  set total [dict create data 0.0 async 0.0]
  foreach end [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
    set kind [expr {[$end path_group] eq "asynchronous" ? "async" : "data"}]
    set slack [get_property $end slack]
    if {[dict get $worst $kind] eq "none" || $slack < [dict get $worst $kind]} {
      dict set worst $kind $slack
    }
  }
  foreach end [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1000000 \
                 -endpoint_path_count 1 -slack_max 0] {
    set kind [expr {[$end path_group] eq "asynchronous" ? "async" : "data"}]
    dict set total $kind [expr {[dict get $total $kind] + [get_property $end slack]}]
  }
  return [list [dict get $worst data] [dict get $total data] [dict get $worst async] [dict get $total async]]
}

proc npl_number {value} {
  if {$value eq "none"} {
    return none
  }
  return [format %.4f $value]
}

set npl_channel [open $::env(REPORTS_DIR)/6_corners.txt w]
foreach npl_corner $::env(CORNERS) {
  lassign [npl_slacks $npl_corner max] setup_ws setup_tns recovery_ws recovery_tns
  lassign [npl_slacks $npl_corner min] hold_ws hold_tns removal_ws removal_tns
  set npl_line "corner $npl_corner"
  foreach name {setup_ws setup_tns hold_ws hold_tns recovery_ws recovery_tns removal_ws removal_tns} {
    append npl_line " $name [npl_number [set $name]]"
  }
  puts $npl_channel $npl_line
}
close $npl_channel
