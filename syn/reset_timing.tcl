# RESET TIMING
# Placement has buffered the reset net by now, so from the clock tree on the reset input is
# timed like any other port.
unset_path_exceptions -from [get_ports -quiet rst_n]
