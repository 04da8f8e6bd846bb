source [file join [file dirname [info script]] macros.tcl]

# I-CACHE
# One data half on each side, and the tags in the inner column on the right, because the
# F1 hit compare and the way select sit on the I-cache read path.
lfe_place_columns [lfe_macros {*g_half?0?.u_data*}] left
set next [lfe_place_columns [lfe_macros {*g_half?1?.u_data*}] right]
lfe_place_columns [lfe_macros {*way?0?.u_tag_probe* *way?1?.u_tag_probe* *u_tag_fetch*
  *way?2?.u_tag_probe* *way?3?.u_tag_probe*}] right $next
