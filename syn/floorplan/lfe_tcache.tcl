source [file join [file dirname [info script]] macros.tcl]

# TRACE CACHE
# Data rows at the edges and the tag columns inside them, because the P0 tag read is the
# tighter of the two named paths. Each side holds half the tags and one data row.
set tags [lfe_macros {u_tag.*}]
set half [expr {[llength $tags] / 2}]
set next [lfe_place_columns [lfe_macros {u_data.*g_row?0?.*}] left]
lfe_place_columns [lrange $tags 0 [expr {$half - 1}]] left $next
set next [lfe_place_columns [lfe_macros {u_data.*g_row?1?.*}] right]
lfe_place_columns [lrange $tags $half end] right $next
