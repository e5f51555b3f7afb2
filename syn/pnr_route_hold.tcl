# Hold repair on the routed design, timed with its extracted wires

proc aby_read_routed_parasitics {} {
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef [file join $::env(RESULTS_DIR) 5_2_route_hold.spef]
  write_spef $spef
  read_spef $spef
  file delete $spef
}

proc aby_report_hold {label} {
  puts [format "%s: hold WNS at BC %.1f ps, setup WNS at WC %.1f ps" \
          $label [aby_worst_slack BC min] [aby_worst_slack WC max]]
  foreach path_end [find_timing_paths -scenes BC -path_delay min -group_path_count 5 \
                      -endpoint_path_count 1 -sort_by_slack] {
    puts [format "  %-40s %.1f" [get_full_name [get_property $path_end endpoint]] \
            [get_property $path_end slack]]
  }
}

proc aby_worst_slack {scene delay} {
  set worst [lindex [find_timing_paths -scenes $scene -path_delay $delay -sort_by_slack] 0]
  if {$worst == ""} {
    error "no $delay paths at $scene"
  }
  return [get_property $worst slack]
}

set block [ord::get_db_block]
set hold_margin $::env(ABY_ROUTE_HOLD_MARGIN)
set rounds $::env(ABY_ROUTE_HOLD_ROUNDS)
if {[env_var_exists_and_non_empty DONT_USE_CELLS]} {
  set_dont_use $::env(DONT_USE_CELLS)
}

define_process_corner -ext_model_index 0 X

# Same router settings as the flow's own pass
if {![info exists ::all_args]} {
  error "the flow's detailed_route arguments (all_args) are not set"
}

for {set round 1} {$round <= $rounds} {incr round} {
  aby_read_routed_parasitics
  aby_report_hold "routed hold round $round"

  # The margin sets the first repair's target. A later round runs only while
  # hold still fails, because each one routes the whole block again.
  set target [expr {$round == 1 ? $hold_margin : 0}]
  if {[aby_worst_slack BC min] >= $target} {
    break
  }

  # Buffer hold misses with the routed wires, keeping setup at zero or above.
  # Hold repair only adds buffers, so an unchanged count means nothing to route.
  set cells_before [llength [$block getInsts]]
  log_cmd repair_timing -hold -hold_margin $hold_margin -setup_margin 0 -verbose
  if {[llength [$block getInsts]] == $cells_before} {
    break
  }

  log_cmd global_route -start_incremental
  log_cmd detailed_placement
  log_cmd global_route -end_incremental
  check_placement -verbose

  # A second detailed_route in this process routes every net again whatever
  # wires it finds, so we clear them all and let it start clean.
  foreach net [$block getNets] {
    if {![$net isSpecial] && [$net getWire] != "NULL"} {
      odb::dbWire_destroy [$net getWire]
    }
  }
  log_cmd detailed_route {*}$::all_args
}

aby_read_routed_parasitics
aby_report_hold "routed hold done"

