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
# The column stands back to back with the left groups, because a gap of a
# few um would hold no rows.
place_columns [unplaced_macros] $group_edge 293 430 8
