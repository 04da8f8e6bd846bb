source [file join [file dirname [info script]] macros.tcl]

# PREDICTOR
# Each bank on its own side, with the BTB at the edge and the TAGE tables and the ITT
# inside it. All three are read in P0, so the smaller TAGE and ITT macros take the columns
# nearest the logic, where their many small reads gain most.
foreach bank {0 1} side {left right} {
  set next [lfe_place_columns [lfe_macros [list u_btb.g_bank?$bank?.*]] $side]
  lfe_place_columns [lfe_macros [list u_tage.g_copy*.g_bank?$bank?.* u_itt.g_bank?$bank?.*]] $side $next
}
