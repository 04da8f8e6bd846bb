source [file join [file dirname [info script]] macros.tcl]

# TRACE CACHE
# Data rows at the edges and the tag RAMs inside them, because the P0 tag read is the tighter
# of the two named paths. Each side holds one data row of each copy and the RAMs of four ways
# in both copies.
set next [lfe_place_columns [lfe_macros {u_read.u_data.*g_row?0?.* u_read_b.u_data.*g_row?0?.*}] left]
lfe_place_columns [lfe_macros {*g_tag?0?.* *g_tag?1?.* *g_tag?2?.* *g_tag?3?.*}] left $next
set next [lfe_place_columns [lfe_macros {u_read.u_data.*g_row?1?.* u_read_b.u_data.*g_row?1?.*}] right]
lfe_place_columns [lfe_macros {*g_tag?4?.* *g_tag?5?.* *g_tag?6?.* *g_tag?7?.*}] right $next
