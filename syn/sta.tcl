# Slow-corner timing of one synthesized netlist, written as a sectioned report
set platform $::env(FLOW_HOME)/platforms/asap7
set netlist $::env(NETLIST)
set top $::env(SYN_TOP)
set report $::env(REPORT)
set path_count 10

# OpenSTA on its own has no database, so it reads no LEF and buffers nothing
set openroad [llength [info commands initialize_floorplan]]
set sta_start [clock seconds]
proc stage {name} {
  puts "stage $name at [expr {[clock seconds] - $::sta_start}] s"
  flush stdout
}

if {$openroad} {
  read_lef $platform/lef/asap7_tech_1x_201209.lef
  read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
  read_lef $platform/lef/fakeram7_256x32.lef
}
foreach lib [split $::env(WC_LIBS)] {
  read_liberty $lib
}
stage "libraries read"
read_verilog $netlist
stage "netlist read"
link_design $top
stage "design linked"
read_sdc $::env(SDC)

# Counts as synthesized, before any buffering
set cells 0
set flops 0
set macros 0
foreach inst [get_cells -hierarchical *] {
  if {!$openroad && [get_property $inst is_hierarchical]} {
    continue
  }
  set master [get_property $inst ref_name]
  if {[string match TAPCELL* $master] || [string match FILLER* $master]} {
    continue
  }
  incr cells
  if {[string match fakeram* $master]} {
    incr macros
  } elseif {[string match DFF* $master] || [string match SDF* $master]} {
    incr flops
  }
}

# The flow drops the buffers that ABC inserted once the floorplan is made,
# because ABC chains them on wide nets. We do the same, then buffer the ports
# and the wide nets (reset among them) by gain. There is no placement, so the
# slack has no wire delay in it.
#
# STA_REPAIR=0 keeps ABC's buffers and only buffers the ports, for a netlist
# too large for the repair step. The stock steps ran for over an hour past
# 10 GB on the whole small build without finishing. OpenSTA on its own keeps
# ABC's buffers and leaves the ports as the SDC drives and loads them.
stage "counted"
set repair [expr {![info exists ::env(STA_REPAIR)] || $::env(STA_REPAIR) != 0}]
if {!$openroad} {
  set buffering none
} else {
  initialize_floorplan -utilization 30 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
  set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
  if {$repair} {
    remove_buffers
    buffer_ports
    repair_design -pre_placement -buffer_gain 4.0
    set buffering repaired
  } else {
    buffer_ports
    set buffering ports
  }
  stage "buffered"
}

set fh [open $report w]
puts $fh "=== summary"
puts $fh "build $::env(BUILD)"
puts $fh "top $top"
puts $fh "cells $cells"
puts $fh "flops $flops"
puts $fh "macros $macros"
puts $fh "buffering $buffering"
puts $fh [format "worst_setup_slack %.1f" [sta::worst_slack -max]]
stage "setup timed"
puts $fh [format "worst_hold_slack %.1f" [sta::worst_slack -min]]
stage "hold timed"

# Combinational cells between the launching and capturing flop or port
proc logic_depth {path_end} {
  set depth 0
  foreach pin [[$path_end path] pins] {
    if {[get_property $pin direction] != "output"} {
      continue
    }
    set cell [get_cells -quiet -of_objects $pin]
    if {$cell == ""} {
      continue
    }
    if {![regexp {^(DFF|SDF|DHL|DLL|ICG|fakeram)} [get_property $cell ref_name]]} {
      incr depth
    }
  }
  return $depth
}

# Ten worst endpoints, one path each. Port paths sit in the virtual clock's
# group, so the search returns ten of each group and we keep the worst ten.
puts $fh "=== paths"
set paths [lrange [find_timing_paths -path_delay max -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack] 0 [expr {$path_count - 1}]]
foreach path $paths {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $fh [format "%.1f %d %s %s" [get_property $path slack] [logic_depth $path] $start $end]
}
stage "worst paths"
# Paths that leave one unit for another, one for each boundary in
# syn/crossings.txt. The netlist is read flat, so a unit is the set of cells
# whose names start with its instance name. aby_lsu_l1d holds just the
# load-store unit and the L1, so it gets the boundaries between those two.
#
# Synthesis keeps a unit as its own module (u_fetch/u_ibuf/...) only when its
# logic outside its own kept submodules passes the flow's keep size. Otherwise
# the unit is flattened into the top and its names are joined with a dot
# (u_rfc.bypass, u_rfc.u_wstage/...), so we take the unit up to the first
# slash or dot.
proc unit_of {name} {
  regexp {^[^/.]+} $name unit
  return $unit
}

if {$top == "aby_sm" || $top == "aby_lsu_l1d"} {
  set crossings {}
  set handle [open $::env(CROSSINGS)]
  foreach line [split [read $handle] \n] {
    set units [regexp -all -inline {\mu_[a-z0-9_]+} $line]
    if {[string match #* [string trim $line]] || [llength $units] == 0} {
      continue
    }
    if {$top == "aby_lsu_l1d" && [llength [lsearch -all -not -regexp $units {^u_(lsu|l1d)$}]] > 0} {
      continue
    }
    lappend crossings $units
  }
  close $handle

  puts $fh "=== boundaries"
  set registers [dict create]
  set cells [dict create]
  foreach inst [get_cells *] {
    dict lappend cells [unit_of [get_full_name $inst]] $inst
  }
  foreach inst [all_registers -cells] {
    dict lappend registers [unit_of [get_full_name $inst]] $inst
  }
  foreach crossing $crossings {
    set first [lindex $crossing 0]
    set last [lindex $crossing end]
    set through {}
    foreach unit [lrange $crossing 1 end-1] {
      if {[dict exists $cells $unit]} {
        lappend through -through [get_pins -of_objects [dict get $cells $unit] \
          -filter "direction == output"]
      }
    }
    set path ""
    if {[dict exists $registers $first] && [dict exists $registers $last]} {
      set path [lindex [find_timing_paths -path_delay max -sort_by_slack \
        -from [dict get $registers $first] {*}$through -to [dict get $registers $last]] 0]
    }
    if {$path == ""} {
      puts $fh "none 0 [join $crossing ->] - -"
      continue
    }
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts $fh [format "%.1f %d %s %s %s" [get_property $path slack] [logic_depth $path] \
      [join $crossing ->] $start $end]
    stage "crossing [join $crossing ->]"
  }
}
puts $fh "=== end"
close $fh

report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > [file rootname $report].paths
stage "done"
