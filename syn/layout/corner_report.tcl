# worst and total slack at each corner, for the table of results
set npl_channel [open $::env(REPORTS_DIR)/6_corners.txt w]
foreach npl_corner $::env(CORNERS) {
  puts $npl_channel [format "corner %s setup_ws %.4f setup_tns %.4f hold_ws %.4f hold_tns %.4f" $npl_corner \
    [worst_slack -max -corner $npl_corner] [total_negative_slack -max -corner $npl_corner] \
    [worst_slack -min -corner $npl_corner] [total_negative_slack -min -corner $npl_corner]]
}
close $npl_channel
