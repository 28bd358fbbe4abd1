# Memory macros in rows along the bottom and top of the core
#
# The macro placer scatters the register files over the core. We place them
# ourselves, with origins on the M4 track pitch and the cell row height so that
# every pin lies on a track, and keep the middle of the core for the cells.
# Where a unit has macros of several sizes, the pitch is that of the largest.
set grid_x 0.432
set grid_y 2.16
set channel_x 5.5
set channel_y 4.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# Macros by name, so that banks stay together
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

if {[llength $macros] > 0} {
  set width 0.0
  set height 0.0
  foreach entry $macros {
    set master [[lindex $entry 1] getMaster]
    set width [expr {max($width, [$master getWidth] / double($dbu))}]
    set height [expr {max($height, [$master getHeight] / double($dbu))}]
  }
  set pitch_x [expr {ceil(($width + $channel_x) / $grid_x) * $grid_x}]
  set pitch_y [expr {ceil(($height + $channel_y) / $grid_y) * $grid_y}]
  set columns [expr {int(($core_ux - $core_lx - $channel_x) / $pitch_x)}]
  set rows [expr {int(ceil([llength $macros] / double($columns)))}]
  set columns [expr {int(ceil([llength $macros] / double($rows)))}]

  # Centre the columns, leaving the channel on the left for the pins
  set start_x [expr {$core_lx + ($core_ux - $core_lx - $columns * $pitch_x + $channel_x) / 2.0}]
  set start_x [expr {ceil($start_x / $grid_x) * $grid_x}]
  set bottom_y [expr {ceil(($core_ly + $channel_y) / $grid_y) * $grid_y}]
  set top_y [expr {floor(($core_uy - $channel_y - $height) / $grid_y) * $grid_y}]

  set bottom_levels [expr {($rows + 1) / 2}]
  set top_levels [expr {$rows / 2}]
  if {$bottom_y + ($bottom_levels - 1) * $pitch_y + $height + $channel_y > $top_y - ($top_levels - 1) * $pitch_y} {
    error "macro array: $rows rows of $columns columns do not fit in the core"
  }

  # Even rows fill upwards from the bottom, odd rows downwards from the top
  set index 0
  foreach entry $macros {
    set row [expr {$index / $columns}]
    set column [expr {$index % $columns}]
    set level [expr {$row / 2}]
    if {$row % 2 == 0} {
      set y [expr {$bottom_y + $level * $pitch_y}]
    } else {
      set y [expr {$top_y - $level * $pitch_y}]
    }
    set x [expr {$start_x + $column * $pitch_x}]
    set inst [lindex $entry 1]
    $inst setPlacementStatus PLACED
    $inst setOrient R0
    $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
    $inst setPlacementStatus LOCKED
    incr index
  }
  puts "macro array: $rows rows of $columns columns, pitch $pitch_x by $pitch_y um"
}
