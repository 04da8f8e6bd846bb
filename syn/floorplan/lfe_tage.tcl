source [file join [file dirname [info script]] macros.tcl]

# TAGE
# One bank on each side, base tables at the edge and the tagged tables inward in order. The
# second read copy of each table stands beside the first.
foreach bank {0 1} side {left right} {
  set tables [list g_copy?0?.g_bank?$bank?.u_base.* g_copy?1?.g_bank?$bank?.u_base.*]
  foreach table {0 1 2 3 4 5} {
    lappend tables g_copy?0?.g_bank?$bank?.g_table?$table?.* g_copy?1?.g_bank?$bank?.g_table?$table?.*
  }
  lfe_place_columns [lfe_macros $tables] $side
}
