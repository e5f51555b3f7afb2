# Setup at the slow corner and hold at the fast corner, after the flow's final report

# A path end from find_timing_paths is freed by the next search, so each slack
# is read before the next call.
proc aby_corner_slacks {scene delay} {
  set worst [lindex [find_timing_paths -scenes $scene -path_delay $delay -sort_by_slack] 0]
  if {$worst == ""} {
    error "no $delay paths at $scene"
  }
  set worst_slack [get_property $worst slack]
  set total 0.0
  foreach path_end [find_timing_paths -scenes $scene -path_delay $delay \
                      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
    set total [expr {$total + [get_property $path_end slack]}]
  }
  return [list $worst_slack $total]
}

lassign [aby_corner_slacks WC max] setup_wns setup_tns
lassign [aby_corner_slacks BC min] hold_wns hold_tns

set fh [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $fh [format "setup_wns WC %.1f" $setup_wns]
puts $fh [format "setup_tns WC %.1f" $setup_tns]
puts $fh [format "hold_wns BC %.1f" $hold_wns]
puts $fh [format "hold_tns BC %.1f" $hold_tns]
close $fh
