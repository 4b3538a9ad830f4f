# Macro placement at the core edge

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]

# Stack the macros in columns from the lower left corner. Each is mirrored
# so that its pins, which sit on its left edge, face the cells to its right.
set x [expr {$core_left + $halo_x}]
set y [expr {$core_bottom + $halo_y}]
set column_width 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]

  # Start a new column when the macro would pass the top of the core
  if {$y + $height + $halo_y > $core_top && $y > $core_bottom + $halo_y} {
    set x [expr {$x + $column_width + 2 * $halo_x}]
    set y [expr {$core_bottom + $halo_y}]
    set column_width 0.0
  }

  puts "macro_edge: [$inst getName] at $x $y"
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation MY
  set y [expr {$y + $height + 2 * $halo_y}]
  set column_width [expr {max($column_width, $width)}]
}
