# Place every macro by rule, ahead of the macro placer, which then leaves
# them where they are. The macros stand in columns with their pin edge
# (left) facing a channel of standard cells as wide as the column pitch
# allows, because a wide word brings over a thousand pins to that edge.
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x0 [ord::dbu_to_microns [$core xMin]]
set core_y0 [ord::dbu_to_microns [$core yMin]]
set core_x1 [ord::dbu_to_microns [$core xMax]]
set core_y1 [ord::dbu_to_microns [$core yMax]]

set macros {}
set width 0
set height 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend macros [$inst getName]
    set width [expr {max($width, [ord::dbu_to_microns [$master getWidth]])}]
    set height [expr {max($height, [ord::dbu_to_microns [$master getHeight]])}]
  }
}
set macros [lsort -dictionary $macros]
set count [llength $macros]

# rows and columns, with at least 10 um between rows
set rows [expr {max(1, min($count, int(($core_y1 - $core_y0) / ($height + 10))))}]
set columns [expr {int(ceil(double($count) / $rows))}]
set rows [expr {int(ceil(double($count) / $columns))}]
set x_pitch [expr {($core_x1 - $core_x0) / $columns}]
set y_pitch [expr {($core_y1 - $core_y0) / $rows}]
if {$x_pitch < $width + 10} {
  error "macro_grid: $count macros of $width um do not fit in [expr {$core_x1 - $core_x0}] um"
}

# 2.16 um is a multiple of the row height and of the M4 pitch, so the pins
# stay on tracks, and 0.432 um of the site width and the M5 pitch
proc snap {value grid} {
  return [expr {floor($value / $grid + 1e-6) * $grid}]
}

set index 0
foreach name $macros {
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  set x [snap [expr {$core_x0 + ($column + 1) * $x_pitch - $width - 2}] 0.432]
  set y [snap [expr {$core_y0 + $row * $y_pitch + ($y_pitch - $height) / 2}] 2.16]
  place_macro -macro_name $name -location [list $x $y] -orientation R0 -exact
  [$block findInst $name] setPlacementStatus FIRM
  incr index
}
puts "macro_grid: $count macros in $columns columns of $rows"
