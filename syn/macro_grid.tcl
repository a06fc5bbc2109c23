# Macro placement in a fixed grid

# Place every macro of the design in a grid of MACRO_GRID_ROWS rows and
# MACRO_GRID_COLUMNS columns, spread evenly over the core less a ring of
# MACRO_GRID_MARGIN um at its edges, in the order of their names
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set rows $::env(MACRO_GRID_ROWS)
set columns $::env(MACRO_GRID_COLUMNS)
set margin [expr { int($::env(MACRO_GRID_MARGIN) * $dbu) }]
set site_width 54
set row_height 270

# Order the macros by name, which follows the generate loops of the RTL
set names {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend names [$inst getName]
  }
}
if { [llength $names] != $rows * $columns } {
  error "macro_grid: [llength $names] macros, not [expr $rows * $columns]"
}
set macros {}
foreach name [lsort -dictionary $names] {
  lappend macros [$block findInst $name]
}

# Spread the macros evenly over the core inside the ring, on the site grid
set width [[[lindex $macros 0] getMaster] getWidth]
set height [[[lindex $macros 0] getMaster] getHeight]
set left [expr { [$core xMin] + $margin }]
set bottom [expr { [$core yMin] + $margin }]
set pitch_x [expr { ([$core dx] - 2 * $margin - $columns * $width) / $columns }]
set pitch_y [expr { ([$core dy] - 2 * $margin - $rows * $height) / $rows }]
if { $pitch_x < 0 || $pitch_y < 0 } {
  error "macro_grid: $rows x $columns macros do not fit the core"
}
set index 0
foreach inst $macros {
  set column [expr { $index / $rows }]
  set row [expr { $index % $rows }]
  set x [expr { $left + $pitch_x / 2 + $column * ($width + $pitch_x) }]
  set y [expr { $bottom + $pitch_y / 2 + $row * ($height + $pitch_y) }]
  set x [expr { [$core xMin] + (($x - [$core xMin]) / $site_width) * $site_width }]
  set y [expr { [$core yMin] + (($y - [$core yMin]) / $row_height) * $row_height }]

  # Let the macro placer snap the macro so that its pins sit on the routing
  # tracks of their layer. Off-track pins left the router without a path to
  # them (DRT-0255).
  place_macro -macro_name [$inst getName] -location [list [expr { double($x) / $dbu }] [expr { double($y) / $dbu }]] -orientation R0
  incr index
}
puts "macro_grid: placed $index macros, [expr double($pitch_x) / $dbu] um apart across and [expr double($pitch_y) / $dbu] um apart down"
