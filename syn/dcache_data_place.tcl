# L1 data array macro placement

# Place the 64 data macros in a fixed grid of 4 rows and 16 columns, one
# column pair per bank. The macro placer stops on an assertion in this design,
# which has no standard cells.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set rows 4
set columns 16
set site_width 54
set row_height 270

# Order the macros by bank, lane and way pair
set names {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend names [$inst getName]
  }
}
if { [llength $names] != $rows * $columns } {
  error "dcache_data_place: [llength $names] macros, not [expr $rows * $columns]"
}
set macros {}
foreach name [lsort -dictionary $names] {
  lappend macros [$block findInst $name]
}

# Spread the macros evenly over the core, on the site grid
set width [[[lindex $macros 0] getMaster] getWidth]
set height [[[lindex $macros 0] getMaster] getHeight]
set pitch_x [expr { ([$core dx] - $columns * $width) / $columns }]
set pitch_y [expr { ([$core dy] - $rows * $height) / $rows }]
set index 0
foreach inst $macros {
  set column [expr { $index / $rows }]
  set row [expr { $index % $rows }]
  set x [expr { [$core xMin] + $pitch_x / 2 + $column * ($width + $pitch_x) }]
  set y [expr { [$core yMin] + $pitch_y / 2 + $row * ($height + $pitch_y) }]
  set x [expr { [$core xMin] + (($x - [$core xMin]) / $site_width) * $site_width }]
  set y [expr { [$core yMin] + (($y - [$core yMin]) / $row_height) * $row_height }]
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  incr index
}
puts "dcache_data_place: placed $index macros"
