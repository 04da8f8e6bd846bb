# Times are in picoseconds, the unit of the ASAP7 standard-cell libraries.

# CLOCK
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# The interface specification gives no port timing, so the far side of every port takes a
# fifth of the period.
set port_max_delay [expr {$clock_period * 0.2}]
set input_min_delay 50

# An output must keep its old value until the earliest arrival that a neighbour's inputs
# assume (input_min_delay), because hold on a wire between blocks laid out apart is checked
# only through these two budgets.
set output_min_delay [expr {-$input_min_delay}]

set input_ports [all_inputs -no_clocks]

set_input_delay -clock clk -max $port_max_delay $input_ports
set_input_delay -clock clk -min $input_min_delay $input_ports
set_output_delay -clock clk -max $port_max_delay [all_outputs]
set_output_delay -clock clk -min $output_min_delay [all_outputs]

# RESET
# The reset net is not buffered before placement, so only data paths are timed until then.
set_false_path -from [get_ports rst_n]
