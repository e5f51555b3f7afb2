# Place, buffer and time one synthesized FP lane module at the slow corner
set platform $::env(FLOW_HOME)/platforms/asap7
set out $::env(OUT_DIR)
set period 2500
set input_delay $::env(INPUT_DELAY)

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib [split $::env(LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $::env(TOP)

# Every stage clock port carries the one core clock. The clocks are ideal, so
# the gate insertion delay and skew of the real clock tree are not included.
create_clock -name clk -period $period [get_ports {stage_clk*}]
set data_inputs [all_inputs -no_clocks]
# Operands come from the dispatch registers through a lane mux
set_input_delay $input_delay -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]
set_max_fanout 16 [current_design]

# Rough placement for wire estimates
initialize_floorplan -utilization 45 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
source $platform/openRoad/make_tracks.tcl
place_pins -hor_layers M4 -ver_layers M5
global_placement -density 0.6 -skip_io
source $platform/setRC.tcl
estimate_parasitics -placement

puts "=== before buffering"
report_worst_slack -max -digits 1

set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
repair_design
estimate_parasitics -placement

puts "=== after repair_design"
report_worst_slack -max -digits 1
group_path -name in2reg -from $data_inputs -to [all_registers -data_pins]
group_path -name reg2reg -from [all_registers -clock_pins] -to [all_registers -data_pins]
group_path -name reg2out -from [all_registers -clock_pins] -to [all_outputs]
report_checks -path_delay max -group_path_count 1 -format full_clock_expanded -fields {fanout cap slew} -digits 1 > $out/paths.rpt
report_checks -path_delay max -group_path_count 1 -format end -digits 1
report_tns -digits 1

# Worst slack into each pipeline stage, keyed by the register name prefix
set stage_pins [dict create]
foreach pin [all_registers -data_pins] {
  set cell [get_full_name [get_cells -of_objects $pin]]
  if {![regexp {^(s[0-9]+)_} $cell -> stage]} {
    set stage out
  }
  dict lappend stage_pins $stage $pin
}
foreach stage [lsort [dict keys $stage_pins]] {
  set path [lindex [find_timing_paths -path_delay max -to [dict get $stage_pins $stage]] 0]
  puts [format "stage %-4s worst slack %8.1f ps" $stage [get_property $path slack]]
}
