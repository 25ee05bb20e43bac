# MACRO LOOKUP
proc block_macros {pattern} {
  set names {}
  foreach inst [[ord::get_db_block] getInsts] {
    if { [[$inst getMaster] isBlock] && [regexp -- $pattern [$inst getName]] } {
      lappend names [$inst getName]
    }
  }
  return [lsort -dictionary $names]
}

proc unplaced_macros {} {
  set names {}
  foreach inst [[ord::get_db_block] getInsts] {
    if { [[$inst getMaster] isBlock] && ![$inst isPlaced] } {
      lappend names [list [[$inst getMaster] getName] [$inst getName]]
    }
  }
  set sorted {}
  foreach pair [lsort -dictionary -index 1 [lsort -dictionary -index 0 $names]] {
    lappend sorted [lindex $pair 1]
  }
  return [lsort -command compare_masters $sorted]
}

proc compare_masters {a b} {
  set block [ord::get_db_block]
  set master_a [[[$block findInst $a] getMaster] getName]
  set master_b [[[$block findInst $b] getMaster] getName]
  if { $master_a ne $master_b } {
    return [string compare $master_a $master_b]
  }
  return [string compare -nocase $a $b]
}

proc macro_size {name} {
  set master [[[ord::get_db_block] findInst $name] getMaster]
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  return [list [expr { [$master getWidth] / double($dbu) }] [expr { [$master getHeight] / double($dbu) }]]
}

proc expect_macros {names count what} {
  if { [llength $names] != $count } {
    error "expected $count macros of $what, found [llength $names]"
  }
}

# GRID
# Origins and stacking pitch are kept on the 48 nm grid of the M4 tracks,
# where the macro pins land.
proc on_grid {value} {
  return [expr { round($value / 0.048) * 0.048 }]
}

proc above_grid {value} {
  return [expr { ceil($value / 0.048 - 1e-6) * 0.048 }]
}

proc put_macro {name x y orientation} {
  place_macro -macro_name $name -location [list [on_grid $x] [on_grid $y]] \
    -orientation $orientation -exact
}

# MACRO COLUMNS
# Every pin of these macros is on one long edge. The macros are stacked in
# columns from y up to top, and the columns go in pairs whose pin edges face
# each other across a channel of rows. The pairs stand back to back, so the
# only space left between two macros is a channel that holds cells. A macro
# narrower than its column keeps to the back edge, because a notch at the
# back would be a gap too narrow for rows. Returns the right edge of the last
# column.
proc place_columns {names x y top channel} {
  set left [on_grid $x]
  set column 0
  set index 0
  while { $index < [llength $names] } {
    set members {}
    set height $y
    set width 0
    while { $index < [llength $names] } {
      lassign [macro_size [lindex $names $index]] macro_width macro_height
      if { [llength $members] > 0 && $height + $macro_height > $top } {
        break
      }
      lappend members [lindex $names $index]
      set height [expr { $height + [above_grid $macro_height] }]
      set width [expr { max($width, $macro_width) }]
      incr index
    }
    set bottom $y
    foreach name $members {
      lassign [macro_size $name] macro_width macro_height
      if { $column % 2 == 0 } {
        put_macro $name $left $bottom MY
      } else {
        put_macro $name [expr { $left + $width - $macro_width }] $bottom R0
      }
      set bottom [expr { $bottom + [above_grid $macro_height] }]
    }
    set left [above_grid [expr { $left + $width }]]
    if { $column % 2 == 0 && $index < [llength $names] } {
      set left [above_grid [expr { $left + $channel }]]
    }
    incr column
  }
  return $left
}

# CORE EDGE
# Blocks with a few small arrays stack them in columns from the left edge of
# the core, with their pins towards the logic.
proc place_at_core_edge {} {
  set names [unplaced_macros]
  if { [llength $names] == 0 } {
    return
  }
  set core [[ord::get_db_block] getCoreArea]
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  set left [expr { [$core xMin] / double($dbu) + 1 }]
  set bottom [expr { [$core yMin] / double($dbu) + 1 }]
  set top [expr { [$core yMax] / double($dbu) - 1 }]
  place_columns $names $left $bottom $top 12
}
