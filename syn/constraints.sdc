# One core clock at 400 MHz, with boundary delays on every port
set clock_period 2500
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]

# Reset is timed like any other input
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]
