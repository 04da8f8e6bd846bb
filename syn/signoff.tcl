# SIGNOFF FIGURES
# Written after the final report, on the extracted parasitics, one figure a line.
set signoff [open $::env(REPORTS_DIR)/lfe_signoff.rpt w]

# CLOCK
foreach clock [all_clocks] {
  puts $signoff [format "clock_period_ps %.2f" [get_property $clock period]]
}
puts $signoff "clock_count [llength [all_clocks]]"

# SLACK AT BOTH CORNERS
foreach corner {WC BC} {
  set name [string tolower $corner]
  puts $signoff [format "setup_slack_$name %.2f" [worst_slack -max -corner $corner]]
  puts $signoff [format "hold_slack_$name %.2f" [worst_slack -min -corner $corner]]
}

# TIMING CHECKS
# check_setup returns 1 when it finds nothing. The endpoints and ports that it lists are kept
# beside the figures.
set timing_clean [check_setup -verbose -no_input_delay -no_output_delay -multiple_clock \
  -no_clock -unconstrained_endpoints -loops -generated_clocks \
  > $::env(REPORTS_DIR)/lfe_check_setup.rpt]
puts $signoff "timing_check_failed [expr {$timing_clean ? 0 : 1}]"

# ROUTING
# A signal net with two or more pins and no wire was left unrouted.
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "unrouted_nets $unrouted"
puts $signoff "design_routed [design_is_routed]"

# AREA
# Fill, decap and tap cells are left out of the cell area, as in report_design_area.
set dbu_area [expr {double([$block getDbUnitsPerMicron]) ** 2}]
set core_area [expr {[[$block getCoreArea] area] / $dbu_area}]
set cell_area 0.0
set macro_area 0.0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu_area}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] eq "CORE"} {
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $signoff [format "core_area_um2 %.1f" $core_area]
puts $signoff [format "cell_area_um2 %.1f" $cell_area]
puts $signoff [format "macro_area_um2 %.1f" $macro_area]
puts $signoff [format "utilization_percent %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
puts $signoff "macro_count $macro_count"
puts $signoff "antenna_violations [check_antennas]"
close $signoff
