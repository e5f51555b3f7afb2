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

# Clock insertion delay of a unit's flops after the clock tree, at the slow
# and the fast corner. The fast figure keeps the ratio measured on the tree
# of aby_fetch (338 ps mean at BC against 488 ps at WC).
set insertion_slow 300
set insertion_fast 210

# The SM's own ports face the L2 and the host, whose timing is not ours
set external_delay_max 500

# Minimum delays. A hold check at an output captures on the virtual clock's
# slow-corner latency, whatever the corner. At the fast corner the receiving
# flop is clocked as early as ours, so the output's minimum delay gives back
# the difference instead of buffering every registered output.
set input_delay_min 50
set output_delay_min [expr {$insertion_slow - $insertion_fast}]

create_clock -name clk -period $clock_period [get_ports clk]

# Ports are timed against a virtual clock that arrives as late as the flops
# will once the tree is built. Before the tree, the core clock carries the
# same latency as an ideal one, so synthesis sees the plain budgets. The
# flow drops that ideal latency when it propagates the clock, but keeps the
# virtual clock's source latency, which is why it is given as -source.
create_clock -name clk_ports -period $clock_period
set_clock_latency $insertion_slow [get_clocks clk]
set_clock_latency -source $insertion_slow [get_clocks clk_ports]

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
  set_input_delay -max $delay -clock clk_ports $port
  set_input_delay -min $input_delay_min -clock clk_ports $port
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[string first . $name] < 0} {
    set delay $external_delay_max
  } else {
    set delay [expr {$clock_period - [lindex [port_budget $name] 0]}]
  }
  set_output_delay -max $delay -clock clk_ports $port
  set_output_delay -min $output_delay_min -clock clk_ports $port
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]
