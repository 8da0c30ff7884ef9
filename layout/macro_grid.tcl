# Place every macro by rule, ahead of the macro placer, which then leaves
# them where they are. The macros stand in columns with their pin edge
# (left) facing a channel of standard cells, because a wide word brings
# hundreds of pins to that edge.
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x0 [ord::dbu_to_microns [$core xMin]]
set core_y0 [ord::dbu_to_microns [$core yMin]]
set core_x1 [ord::dbu_to_microns [$core xMax]]
set core_y1 [ord::dbu_to_microns [$core yMax]]
set gap 10

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]

# With MACRO_GRID_ORDER set to column, the macros that hold the same columns
# of different arrays stand together, so that the multiplexers between banks
# stay within one bit slice of the die.
if {[info exists ::env(MACRO_GRID_ORDER)] && $::env(MACRO_GRID_ORDER) eq "column"} {
  set keyed {}
  foreach name $macros {
    set column 0
    regexp {g_col\\?\[([0-9]+)\\?\]} $name -> column
    lappend keyed [list $column $name]
  }
  set macros {}
  foreach entry [lsort -integer -index 0 [lsort -dictionary -index 1 $keyed]] {
    lappend macros [lindex $entry 1]
  }
}

proc size_of {block name} {
  set master [[$block findInst $name] getMaster]
  return [list [ord::dbu_to_microns [$master getWidth]] [ord::dbu_to_microns [$master getHeight]]]
}

# fill each column from the bottom while the macros and a gap under each fit
set columns {}
set column {}
set used 0
foreach name $macros {
  lassign [size_of $block $name] width height
  if {[llength $column] && $used + $height + $gap > $core_y1 - $core_y0} {
    lappend columns $column
    set column {}
    set used 0
  }
  lappend column $name
  set used [expr {$used + $height + $gap}]
}
if {[llength $column]} {
  lappend columns $column
}

# the room left across the core is shared out as channels left of each column
set widths 0
foreach column $columns {
  set widest 0
  foreach name $column {
    set widest [expr {max($widest, [lindex [size_of $block $name] 0])}]
  }
  lappend column_widths $widest
  set widths [expr {$widths + $widest}]
}
set channel [expr {($core_x1 - $core_x0 - $widths) / [llength $columns]}]
if {$channel < $gap} {
  error "macro_grid: [llength $macros] macros leave channels of $channel um"
}

# 2.16 um is a multiple of the row height and of the M4 pitch, so the pins
# stay on tracks, and 0.432 um of the site width and the M5 pitch
proc snap {value grid} {
  return [expr {floor($value / $grid + 1e-6) * $grid}]
}

set x $core_x0
foreach column $columns widest $column_widths {
  set x [expr {$x + $channel}]
  set heights 0
  foreach name $column {
    set heights [expr {$heights + [lindex [size_of $block $name] 1]}]
  }
  set spacing [expr {($core_y1 - $core_y0 - $heights) / [llength $column]}]
  set y [expr {$core_y0 + $spacing / 2}]
  foreach name $column {
    place_macro -macro_name $name -location [list [snap $x 0.432] [snap $y 2.16]] \
      -orientation R0 -exact
    [$block findInst $name] setPlacementStatus FIRM
    set y [expr {$y + [lindex [size_of $block $name] 1] + $spacing}]
  }
  set x [expr {$x + $widest}]
}
puts "macro_grid: [llength $macros] macros in [llength $columns] columns"
