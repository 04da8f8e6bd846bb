# Times are in picoseconds, the unit of the ASAP7 standard-cell libraries.

# CLOCK AND BUDGETS
# These follow lfe_top.sdc, so that a unit is held to the clock and port budgets of the top.
set clock_period 2500
set port_max_delay [expr {$clock_period * 0.2}]
set input_min_delay 50

# An output must keep its old value until the earliest arrival that the neighbouring unit's
# inputs assume (input_min_delay), because hold on a wire between units laid out apart is
# checked only through these two budgets.
set output_min_delay [expr {-$input_min_delay}]

# A unit without a clock port (the decoders) is timed from a virtual clock at its ports.
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clock_period [get_ports clk]
  set input_ports [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
} else {
  create_clock -name clk -period $clock_period
  set input_ports [all_inputs]
}

# PORT BUDGETS
set_input_delay -clock clk -max $port_max_delay $input_ports
set_input_delay -clock clk -min $input_min_delay $input_ports
set_output_delay -clock clk -max $port_max_delay [all_outputs]
set_output_delay -clock clk -min $output_min_delay [all_outputs]

# RESET
# The reset net is not buffered before placement, so only data paths are timed until then.
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}
