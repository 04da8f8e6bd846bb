# RESET TIMING
# Placement has buffered the reset net by now, so from the clock tree on the reset input is
# timed like any other port. The decoders have no reset.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  unset_path_exceptions -from $reset_port
}
