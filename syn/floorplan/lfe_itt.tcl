source [file join [file dirname [info script]] macros.tcl]

# ITT
# One bank on each side.
lfe_place_columns [lfe_macros {g_bank?0?.*}] left
lfe_place_columns [lfe_macros {g_bank?1?.*}] right
