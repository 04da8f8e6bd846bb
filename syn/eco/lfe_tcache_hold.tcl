# HOLD ECO AFTER ROUTING
# The trace cache's RAM clocks arrive late at the fast corner, and hold repair on global
# routes leaves some of their write pins a picosecond short once the wires are extracted.
# Each end under the margin on extracted wires gets one buffer in front of its pin, where
# its setup slack can take the delay, and the touched nets are routed again.
set hold_margin 5.0
set setup_reserve 200.0
set buffer_cell BUFx2_ASAP7_75t_R
set spef_file $::env(RESULTS_DIR)/5_2_route_hold.spef

# EXTRACTED TIMING
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $spef_file
read_spef $spef_file
file delete $spef_file

# ENDS TO PAD
set pad_pins {}
foreach path [find_timing_paths -path_delay min -corner BC -group_path_count 1000 \
    -endpoint_path_count 1 -slack_max $hold_margin] {
  set pin [get_property $path endpoint]
  set setup_path [find_timing_paths -path_delay max -corner WC -to $pin]
  set setup_slack [get_property $setup_path slack]
  set hold_slack [get_property $path slack]
  if {$setup_slack < $setup_reserve} {
    puts [format "hold ECO: %s left, hold %.2f, setup %.2f" [get_full_name $pin] \
      $hold_slack $setup_slack]
    continue
  }
  puts [format "hold ECO: %s buffered, hold %.2f, setup %.2f" [get_full_name $pin] \
    $hold_slack $setup_slack]
  lappend pad_pins $pin
}

# BUFFERS AND ROUTES
if {[llength $pad_pins] > 0} {
  global_route -start_incremental
  foreach pin $pad_pins {
    insert_buffer -buffer_cell $buffer_cell -load_pins $pin -buffer_name hold_eco \
      -net_name hold_eco
  }
  detailed_placement
  check_placement
  global_route -end_incremental
  detailed_route -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt -verbose 1
}
