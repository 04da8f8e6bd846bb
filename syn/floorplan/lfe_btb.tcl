source [file join [file dirname [info script]] macros.tcl]

# BTB
# One bank on each side, as in next-PC select, so that both banks' P0 reads are equally short.
lfe_place_columns [lfe_macros {g_bank?0?.*}] left
lfe_place_columns [lfe_macros {g_bank?1?.*}] right
