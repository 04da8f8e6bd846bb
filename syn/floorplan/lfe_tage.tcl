source [file join [file dirname [info script]] macros.tcl]

# TAGE
# One bank on each side, base table at the edge and the tagged tables inward in order.
foreach bank {0 1} side {left right} {
  lfe_place_columns [lfe_macros [list g_bank?$bank?.u_base.* g_bank?$bank?.g_table?*]] $side
}
