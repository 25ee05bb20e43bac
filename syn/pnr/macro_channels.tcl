# Usage: ODB=<2_3_floorplan_tapcell.odb or later> openroad -exit -no_init syn/pnr/macro_channels.tcl
read_db $::env(ODB)
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

set boxes {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    set box [$inst getBBox]
    lappend boxes [list [$inst getName] [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
  }
}

set rows {}
foreach row [$block getRows] {
  set box [$row getBBox]
  lappend rows [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
  set row_height [$box dy]
}

proc has_row {x0 y0 x1 y1} {
  global rows
  foreach row $rows {
    lassign $row rx0 ry0 rx1 ry1
    if { $rx0 < $x1 && $rx1 > $x0 && $ry0 < $y1 && $ry1 > $y0 } {
      return 1
    }
  }
  return 0
}

proc is_filled {x0 y0 x1 y1} {
  global boxes
  foreach other $boxes {
    lassign $other name ox0 oy0 ox1 oy1
    if { $ox0 <= $x0 && $ox1 >= $x1 && $oy0 <= $y0 && $oy1 >= $y1 } {
      return 1
    }
  }
  return 0
}

# FACING PAIRS
# A gap below one row height is left where a macro edge is off the 48 nm
# grid, and no cell fits in it, so it counts as abutting. A gap that a third
# macro closes or enters is left to that macro's own pairs.
set channels 0
set rowless 0
set narrowest {}
foreach a $boxes {
  lassign $a name_a ax0 ay0 ax1 ay1
  foreach b $boxes {
    lassign $b name_b bx0 by0 bx1 by1
    if { $name_a eq $name_b } {
      continue
    }
    set gaps {}
    if { $bx0 > $ax1 && min($ay1, $by1) > max($ay0, $by0) } {
      lappend gaps [list $ax1 [expr { max($ay0, $by0) }] $bx0 [expr { min($ay1, $by1) }] \
        [expr { $bx0 - $ax1 }]]
    }
    if { $by0 > $ay1 && min($ax1, $bx1) > max($ax0, $bx0) } {
      lappend gaps [list [expr { max($ax0, $bx0) }] $ay1 [expr { min($ax1, $bx1) }] $by0 \
        [expr { $by0 - $ay1 }]]
    }
    foreach gap $gaps {
      lassign $gap x0 y0 x1 y1 width
      if { $width < $row_height } {
        continue
      }
      if { [is_filled $x0 $y0 $x1 $y1] } {
        continue
      }
      set between 0
      foreach other $boxes {
        lassign $other name ox0 oy0 ox1 oy1
        if { $name ne $name_a && $name ne $name_b && $ox0 < $x1 && $ox1 > $x0 && $oy0 < $y1 && $oy1 > $y0 } {
          set between 1
          break
        }
      }
      if { $between } {
        continue
      }
      incr channels
      set microns [expr { $width / double($dbu) }]
      if { $narrowest eq {} || $microns < $narrowest } {
        set narrowest $microns
      }
      if { ![has_row $x0 $y0 $x1 $y1] } {
        incr rowless
        puts [format "rowless channel %.3f um between %s and %s" $microns $name_a $name_b]
      }
    }
  }
}

puts "macros [llength $boxes] channels $channels rowless $rowless narrowest $narrowest"
if { $rowless > 0 } {
  error "$rowless channels between macros hold no row"
}
