set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x0 [ord::dbu_to_microns [$core xMin]]
set core_y0 [ord::dbu_to_microns [$core yMin]]
set core_x1 [ord::dbu_to_microns [$core xMax]]
set core_y1 [ord::dbu_to_microns [$core yMax]]

set edge_gap   20.0
set bank_gap   100.0
set side_inset 120.0
set stack_gap  140.0

# Every macro has its pins on the lower edge. Rows along the bottom are
# mirrored so that all pins face the middle of the die.

proc macro_size {inst} {
  set master [$inst getMaster]
  return [list [ord::dbu_to_microns [$master getWidth]] [ord::dbu_to_microns [$master getHeight]]]
}

# SORT MACROS
set bank_insts {}
set left_insts {}
set right_insts {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [string map {\\ ""} [$inst getName]]
  if {[regexp {u_dbuf\.u_lines\.g_bank\[(\d+)\]\.g_side\[(\d+)\]} $name -> bank side]} {
    lappend bank_insts [list $bank $side $inst]
  } elseif {[regexp {u_box\.|u_snr\.} $name]} {
    lappend left_insts [list $name $inst]
  } else {
    lappend right_insts [list $name $inst]
  }
}

# DELAY LINE BANKS
# Banks 0 and 1 sit along the bottom, banks 2 and 3 along the top.
foreach entry $bank_insts {
  lassign $entry bank side inst
  lassign [macro_size $inst] width height
  set row_width [expr {4 * $width + 3 * $bank_gap}]
  set x_start [expr {($core_x0 + $core_x1 - $row_width) / 2.0}]
  set column [expr {($bank % 2) * 2 + $side}]
  set x [expr {$x_start + $column * ($width + $bank_gap)}]
  if {$bank < 2} {
    set y [expr {$core_y0 + $edge_gap}]
    set orient MX
  } else {
    set y [expr {$core_y1 - $edge_gap - $height}]
    set orient R0
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
}

set bank_height 0.0
foreach entry $bank_insts {
  set bank_height [expr {max($bank_height, [lindex [macro_size [lindex $entry 2]] 1])}]
}

# SIDE STACKS
# Box and S/N memories stack on the left, the others on the right, each inset
# from the edge to leave room for the ports. Pins face the gap below. A stack
# taller than the room between the bank rows continues in a second column,
# further in, as the four-beam builds need.
proc place_stack {entries side} {
  global core_x0 core_x1 core_y0 core_y1 side_inset stack_gap bank_gap bank_height edge_gap
  set room_y0 [expr {$core_y0 + $edge_gap + $bank_height + $stack_gap}]
  set room_y1 [expr {$core_y1 - $edge_gap - $bank_height - $stack_gap}]
  set room [expr {$room_y1 - $room_y0}]

  # Columns, each as tall as the room allows
  set columns {}
  set column {}
  set total [expr {-$stack_gap}]
  foreach entry [lsort -index 0 $entries] {
    lassign [macro_size [lindex $entry 1]] width height
    if {[llength $column] > 0 && $total + $stack_gap + $height > $room} {
      lappend columns [list $total $column]
      set column {}
      set total [expr {-$stack_gap}]
    }
    lappend column $entry
    set total [expr {$total + $height + $stack_gap}]
  }
  if {[llength $column] > 0} {
    lappend columns [list $total $column]
  }

  set offset 0.0
  foreach item $columns {
    lassign $item total column
    set column_width 0.0
    set y [expr {($room_y0 + $room_y1 + $total) / 2.0}]
    foreach entry $column {
      set inst [lindex $entry 1]
      lassign [macro_size $inst] width height
      set column_width [expr {max($column_width, $width)}]
      if {$side eq "left"} {
        set x [expr {$core_x0 + $side_inset + $offset}]
      } else {
        set x [expr {$core_x1 - $side_inset - $offset - $width}]
      }
      set y [expr {$y - $height}]
      place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
      set y [expr {$y - $stack_gap}]
    }
    set offset [expr {$offset + $column_width + $bank_gap}]
  }
}

place_stack $left_insts left
place_stack $right_insts right
