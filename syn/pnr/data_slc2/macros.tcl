source $::env(SLC_PNR_DIR)/macros.tcl

# BANK GROUPS
# Each bank is one group of two rows of sixteen macros, its four parts side by
# side, and the groups sit in the four corners around the unit's logic.
set channel 12
set row_height [above_grid 166.6]
set groups {{3 3} {475 3} {3 383} {475 383}}
set group_edge 0
for {set bank 0} {$bank < 4} {incr bank} {
  lassign [lindex $groups $bank] x y
  for {set part 0} {$part < 4} {incr part} {
    set names [block_macros [format {g_bank\\?\[%d\\?\]\.u_group\.g_part\\?\[%d\\?\]\.} $bank $part]]
    expect_macros $names 8 "bank $bank part $part"
    set row [expr { $part / 2 }]
    set column_x [expr { $x + ($part % 2) * (8 * 20.352 + 4 * 12) }]
    set bottom [expr { $y + $row * $row_height }]
    set right [place_columns $names $column_x $bottom [expr { $bottom + $row_height }] $channel]
    if { $bank == 0 } {
      set group_edge [expr { max($group_edge, $right) }]
    }
  }
}

# WRITE DATA BUFFER AND OTHER ARRAYS
# The arrays stand back to back with the left groups, because a gap of a few
# um would hold no rows. Half of them end at the top of the lower group and
# half start at the bottom of the upper group, so that the rows of the cross
# between the groups run across the whole die. A column across the cross
# would close the line of macros along the edge of the left groups, and no
# rail would then join the two halves of the grid.
set cross_bottom [expr { [lindex $groups 0 1] + 2 * $row_height }]
set cross_top [lindex $groups 2 1]
set arrays [unplaced_macros]
set lower_count [expr { ([llength $arrays] + 1) / 2 }]
set lower [lrange $arrays 0 [expr { $lower_count - 1 }]]
set lower_height 0
foreach name $lower {
  set lower_height [expr { $lower_height + [above_grid [lindex [macro_size $name] 1]] }]
}
place_columns $lower $group_edge [expr { $cross_bottom - $lower_height }] $cross_top 8
place_columns [lrange $arrays $lower_count end] $group_edge $cross_top \
  [expr { $cross_top + 2 * $row_height }] 8
