# hr_top at 360 MHz

set clock_period 2778
create_clock -name clk -period $clock_period [get_ports clk]

# Clock margins
# Setup: period jitter of the SoC clock source and on-chip variation of the tree, 3.6 % of the period
set_clock_uncertainty -setup 100 [get_clocks clk]
# Hold: skew and on-chip variation of the tree on every path, and skew against the neighbour on inputs
set_clock_uncertainty -hold 20 [get_clocks clk]
# Ideal-clock slew before the tree is built, that of a buffered ASAP7 net of moderate fanout
set_clock_transition 30 [get_clocks clk]

# Budget a third of the period outside the block on either side
set input_ports [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {$clock_period * 0.33}] $input_ports
set_input_delay -clock clk -min 20 $input_ports
set_output_delay -clock clk -max [expr {$clock_period * 0.33}] [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]

# Port electrical environment
# Inputs come from a neighbour's flop or buffer, modelled as the smallest usable ASAP7 buffer
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
# Outputs drive about four gate inputs (0.5 fF each) and a short wire in the neighbour, in fF
set_load 3 [all_outputs]
