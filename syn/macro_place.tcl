# Every SRAM macro of the platform has its signal pins on its left edge, on M4,
# 24 to 72 nm from the ends of its own M4 supply stripes. The router reaches
# such a pin cleanly only from a via just outside that edge, so the macros
# stand in columns along the right side of the core, pins towards the logic
# and on the routing grid, with a free channel in front of each column.
set channel 12.0
set gap 2.0

# A pin is reached by a via from the M5 track that stands 18 nm outside the
# macro's edge (M5 tracks at 12 nm + k * 48 nm), and it must lie on an M4
# track (12 nm + k * 48 nm).
set m5_pitch 0.048
set m5_offset 0.030
set m4_pitch 0.048

# A mirrored macro has its pins on its right edge, so the same track stands
# 18 nm to the right of that edge.
set m5_offset_mirrored -0.006

# HFPS_MACRO_SIDES=both hands the columns to the right and left sides in turn.
# The columns on the left are mirrored, pins towards the logic in the middle.
set both_sides [expr {[info exists ::env(HFPS_MACRO_SIDES)] && $::env(HFPS_MACRO_SIDES) eq "both"}]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

proc macro_size {inst} {
  set master [$inst getMaster]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [list [expr {[$master getWidth] / double($dbu)}] [expr {[$master getHeight] / double($dbu)}]]
}

proc by_size {a b} {
  lassign [macro_size $a] width_a height_a
  lassign [macro_size $b] width_b height_b
  if {$height_a != $height_b} {
    return [expr {$height_a < $height_b ? 1 : -1}]
  }
  return [string compare [$a getName] [$b getName]]
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}

proc on_m4_track {y} {
  return [expr {ceil($y / $::m4_pitch - 1e-6) * $::m4_pitch}]
}

# tallest first, one kind of macro to a column
set column_right $core_right
set column_left $core_left
set side none
set column_width 0.0
set y $core_top
foreach inst [lsort -command by_size $macros] {
  lassign [macro_size $inst] width height
  set y [on_m4_track $y]
  if {$y + $height > $core_top || $width != $column_width} {
    set side [expr {$both_sides && $side eq "right" ? "left" : "right"}]
    if {$side eq "right"} {
      set column_edge $column_right
      set column_right [expr {$column_right - $width - $channel}]
    } else {
      set column_edge $column_left
      set column_left [expr {$column_left + $width + $channel}]
    }
    set column_width $width
    set y [on_m4_track $core_bottom]
  }
  if {$side eq "right"} {
    set x [expr {floor(($column_edge - $width - $m5_offset) / $m5_pitch) * $m5_pitch + $m5_offset}]
    set orientation R0
    set clash [expr {$x < $column_left}]
  } else {
    set x [expr {ceil(($column_edge + $width - $m5_offset_mirrored) / $m5_pitch) * $m5_pitch \
                 + $m5_offset_mirrored - $width}]
    set orientation MY
    set clash [expr {$x + $width > $column_right}]
  }
  if {$clash} {
    error "the macros do not fit in columns beside the core"
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation -exact
  $inst setPlacementStatus LOCKED
  set y [expr {$y + $height + $gap}]
}
