# MACRO COLUMNS
# Macros stand in columns along the left and right core edges with their pins facing the
# core, so that every read path runs straight into the logic between the columns. The
# fakeram pins lie on the left edge of the macro, so the left columns are mirrored (MY).
# A column is centred on the core height and wraps inward when it is full.

proc lfe_core_box {} {
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set dbu [$block getDbUnitsPerMicron]
  return [list [expr {double([$core xMin]) / $dbu}] [expr {double([$core yMin]) / $dbu}] \
    [expr {double([$core xMax]) / $dbu}] [expr {double([$core yMax]) / $dbu}]]
}

# Macros whose instance names match the patterns, in the order given. Names are matched
# without their escapes, so a pattern writes an index bracket as ?.
proc lfe_macros {patterns} {
  set found {}
  foreach pattern $patterns {
    set matched {}
    foreach inst [[ord::get_db_block] getInsts] {
      set name [$inst getName]
      set plain [string map {\\ ""} $name]
      if {[[$inst getMaster] isBlock] && [string match $pattern $plain]
          && [lsearch -exact $found $name] < 0} {
        lappend matched [list $plain $name]
      }
    }
    if {[llength $matched] == 0} {
      error "lfe_macros: no macro matches $pattern"
    }
    foreach entry [lsort -dictionary -index 0 $matched] {
      lappend found [lindex $entry 1]
    }
  }
  return $found
}

# Places the macros in columns from the given edge inward and returns the x of the next
# free column, so that another group can follow on the same side.
proc lfe_place_columns {names side {start ""}} {
  lassign [lfe_core_box] core_x0 core_y0 core_x1 core_y1
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core_height [expr {$core_y1 - $core_y0}]

  # split into columns that fit the core height
  set columns {}
  set column {}
  set used 0.0
  set widths {}
  set width 0.0
  foreach name $names {
    set master [[$block findInst $name] getMaster]
    set macro_width [expr {double([$master getWidth]) / $dbu}]
    set macro_height [expr {double([$master getHeight]) / $dbu + 2 * $halo_y}]
    if {[llength $column] > 0 && $used + $macro_height > $core_height} {
      lappend columns [list $column $used]
      lappend widths $width
      set column {}
      set used 0.0
      set width 0.0
    }
    lappend column [list $name $macro_width $macro_height]
    set used [expr {$used + $macro_height}]
    set width [expr {max($width, $macro_width)}]
  }
  lappend columns [list $column $used]
  lappend widths $width

  if {$start eq ""} {
    set start [expr {$side eq "left" ? $core_x0 + $halo_x : $core_x1 - $halo_x}]
  }
  set edge $start
  foreach entry $columns width $widths {
    lassign $entry column used
    set y [expr {$core_y0 + ($core_height - $used) / 2.0 + $halo_y}]
    foreach macro $column {
      lassign $macro name macro_width macro_height
      if {$side eq "left"} {
        set x $edge
        set orientation MY
      } else {
        set x [expr {$edge - $macro_width}]
        set orientation R0
      }
      place_macro -macro_name $name -location [list $x $y] -orientation $orientation
      set y [expr {$y + $macro_height}]
    }
    if {$side eq "left"} {
      set edge [expr {$edge + $width + 2 * $halo_x}]
    } else {
      set edge [expr {$edge - $width - 2 * $halo_x}]
    }
  }
  return $edge
}
