# Macro placement

# Stack the register-file macros in columns, in the order of their names so
# that the macros of one RAM sit together. Every pin of fakeregfile_128x64
# lies on its left edge, and the macro placer packs macros side by side with
# no more than their halos between them, where the router overflows. The
# columns therefore stand in pairs back to back, the right one mirrored, so
# that each pin edge faces a wide channel of standard cells. The pairs are
# spread evenly over the core's width, and the columns fill half of the
# core's height.
set macro_gap_y 1.0
set macro_band_share 0.5

# Snap each pair to one phase of the routing tracks and rows
# 1.728 um is the common period of the M3 to M7 track pitches and the site
# width. Pairs at some phases left violations at nearly every pin of their
# macros, so every pair takes the phase, from the die's origin, of a pair
# whose pins routed cleanly.
set macro_phase_period 1.728
set macro_phase 1.645

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}

if {[llength $macros] > 0} {
  set macros [lsort -index 0 $macros]
  set master [[lindex $macros 0 1] getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]

  set core [$block getCoreArea]
  set core_x [expr {double([$core xMin]) / $dbu}]
  set core_y [expr {double([$core yMin]) / $dbu}]
  set core_w [expr {double([$core dx]) / $dbu}]
  set core_h [expr {double([$core dy]) / $dbu}]

  # Size the columns and the pairs
  set count [llength $macros]
  set per_column [expr {max(1, int($core_h * $macro_band_share / ($height + $macro_gap_y)))}]
  set columns [expr {int(ceil(double($count) / $per_column))}]
  set per_column [expr {int(ceil(double($count) / $columns))}]
  set pairs [expr {int(ceil($columns / 2.0))}]
  set pair_pitch [expr {$core_w / $pairs}]
  set band_h [expr {$per_column * ($height + $macro_gap_y) - $macro_gap_y}]
  set origin_y [expr {$core_y + ($core_h - $band_h) / 2.0}]

  # Place each pair in the middle of its share of the width
  set index 0
  foreach entry $macros {
    set column [expr {$index / $per_column}]
    set row [expr {$index % $per_column}]
    set pair [expr {$column / 2}]
    set pair_x [expr {$core_x + ($pair + 0.5) * $pair_pitch - $width}]
    set pair_x [expr {$macro_phase + $macro_phase_period
        * round(($pair_x - $macro_phase) / $macro_phase_period)}]
    if {$column % 2 == 0} {
      set x $pair_x
      set orientation R0
    } else {
      set x [expr {$pair_x + $width}]
      set orientation MY
    }
    set y [expr {$origin_y + $row * ($height + $macro_gap_y)}]
    place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orientation
    incr index
  }
  puts "macro_place: $count macros in $columns columns of up to $per_column, in $pairs pairs"
}
