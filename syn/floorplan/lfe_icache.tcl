source [file join [file dirname [info script]] macros.tcl]

# I-CACHE
# One data half on each side. The tags take two columns inside the right half, with the
# fetch tags nearest the logic, because the F1 hit compare feeds the way select of the
# I-cache read. The probe copy serves installs, invalidations and the prefetch probe.
lfe_place_columns [lfe_macros {*g_half?0?.u_data*}] left
set next [lfe_place_columns [lfe_macros {*g_half?1?.u_data*}] right]
set next [lfe_place_columns [lfe_macros {*u_tag_probe*}] right $next]
lfe_place_columns [lfe_macros {*u_tag_fetch*}] right $next
