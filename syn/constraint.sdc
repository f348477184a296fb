# hr_top at 360 MHz

set clock_period 2778
create_clock -name clk -period $clock_period [get_ports clk]

# Budget a third of the period outside the block on either side
set input_ports [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {$clock_period * 0.33}] $input_ports
set_input_delay -clock clk -min 20 $input_ports
set_output_delay -clock clk -max [expr {$clock_period * 0.33}] [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]
