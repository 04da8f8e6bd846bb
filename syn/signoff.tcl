# SIGNOFF FIGURES
# Written after the final report, on the extracted parasitics, one figure a line.
set signoff [open $::env(REPORTS_DIR)/lfe_signoff.rpt w]

puts $signoff [format "setup_slack_wc %.2f" [worst_slack -max -corner WC]]
puts $signoff [format "hold_slack_bc %.2f" [worst_slack -min -corner BC]]

# AREA
# Fill, decap and tap cells are left out of the cell area, as in report_design_area.
set block [ord::get_db_block]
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
