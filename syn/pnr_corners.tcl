# Setup at the slow corner and hold at the fast corner, after the flow's final report
proc aby_corner_slacks {scene delay} {
  set worst [lindex [find_timing_paths -scenes $scene -path_delay $delay -sort_by_slack] 0]
  if {$worst == ""} {
    error "no $delay paths at $scene"
  }
  set total 0.0
  foreach path [find_timing_paths -scenes $scene -path_delay $delay -group_path_count 1000000 \
                  -endpoint_path_count 1 -slack_max 0] {
    set total [expr {$total + [sta::format_time [[$path path] slack] 4]}]
  }
  return [list [sta::format_time [[$worst path] slack] 4] $total]
}

lassign [aby_corner_slacks WC max] setup_wns setup_tns
lassign [aby_corner_slacks BC min] hold_wns hold_tns

set fh [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $fh "setup_wns WC $setup_wns"
puts $fh "setup_tns WC $setup_tns"
puts $fh "hold_wns BC $hold_wns"
puts $fh "hold_tns BC $hold_tns"
close $fh
