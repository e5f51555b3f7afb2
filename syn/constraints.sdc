# One core clock at 400 MHz, with every port held to its side of the boundary budget
set clock_period 2500

# Unit boundary budgets in ps (microarchitecture, Timing at 2.5 ns). A port
# driven straight from a flop gets its clock-to-Q and output buffer, and the
# unit that receives it gets the rest of the cycle less the wire allowance. A
# ready of a valid/ready handshake is a same-cycle signal with a budget on each
# side. Both ends of every boundary together stay within 80% of the period.
set wire_allowance 500
set flop_send 200
set flop_receive [expr {$clock_period - $wire_allowance - $flop_send}]
set ready_send 900
set ready_receive [expr {$clock_period - $wire_allowance - $ready_send}]

# Same-cycle boundary signals other than readies: port pattern, sending budget,
# receiving budget. Each has its row in the timing table.
set same_cycle_ports {}

# The SM's own ports face the L2 and the host, whose timing is not ours
set external_delay_max 500
set input_delay_min 50
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]

proc port_budget {port} {
  foreach entry $::same_cycle_ports {
    lassign $entry pattern send receive
    if {[string match $pattern $port]} {
      return [list $send $receive]
    }
  }
  if {[string match {*.*ready*} $port]} {
    return [list $::ready_send $::ready_receive]
  }
  return [list $::flop_send $::flop_receive]
}

# Reset is timed like any other input
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {[string first . $name] < 0} {
    set delay $external_delay_max
  } else {
    set delay [expr {$clock_period - [lindex [port_budget $name] 1]}]
  }
  set_input_delay -max $delay -clock clk $port
  set_input_delay -min $input_delay_min -clock clk $port
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[string first . $name] < 0} {
    set delay $external_delay_max
  } else {
    set delay [expr {$clock_period - [lindex [port_budget $name] 0]}]
  }
  set_output_delay -max $delay -clock clk $port
  set_output_delay -min $output_delay_min -clock clk $port
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]
