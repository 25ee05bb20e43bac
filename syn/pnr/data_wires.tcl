# PATH POINTS
# Returns {pin cell arrival} for every pin of the worst path through the
# given pins.
proc path_points {args} {
  set file [file join $::env(REPORTS_DIR) data_wires_path.rpt]
  report_checks -path_delay max -corner WC -format full -fields {input_pin} {*}$args > $file
  set channel [open $file r]
  set points {}
  foreach line [split [read $channel] "\n"] {
    if { [regexp {^\s+[-\d.]+\s+([-\d.]+)\s+[\^v]\s+(\S+)\s+\((\S+)\)} $line -> time pin cell] } {
      lappend points [list $pin $cell $time]
    }
  }
  close $channel
  return $points
}

proc is_repeater {cell} {
  return [regexp {^(BUF|INV|HB)} $cell]
}

# FARTHEST MACRO OF EACH GROUP
set block [ord::get_db_block]
set die [$block getDieArea]
set center_x [expr { ([$die xMin] + [$die xMax]) / 2.0 }]
set center_y [expr { ([$die yMin] + [$die yMax]) / 2.0 }]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

puts "group macro distance_um read_wire_ps decode_entry_ps read_end_ps access_wire_ps"
for {set bank 0} {$bank < 4} {incr bank} {
  set farthest ""
  set distance 0
  foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] } {
      continue
    }
    if { ![regexp [format {g_bank\\?\[%d\\?\]\.} $bank] [$inst getName]] } {
      continue
    }
    set box [$inst getBBox]
    set x [expr { ([$box xMin] + [$box xMax]) / 2.0 }]
    set y [expr { ([$box yMin] + [$box yMax]) / 2.0 }]
    set span [expr { (abs($x - $center_x) + abs($y - $center_y)) / $dbu }]
    if { $span > $distance } {
      set distance $span
      set farthest [string map {\\ {}} [$inst getName]]
    }
  }

  # Read side: from the macro's output pin to the first gate that is not a
  # repeater, which is the first level of the read select.
  set points [path_points -through [get_pins -of_objects [get_cells $farthest] -filter "direction == output"]]
  set start ""
  set select ""
  set decode ""
  set end [lindex $points end 2]
  foreach point $points {
    lassign $point pin cell time
    if { $start eq "" } {
      if { [string first $farthest $pin] == 0 && [string match *rd_out* $pin] } {
        set start $time
      }
      continue
    }
    if { ![is_repeater $cell] } {
      set select $time
      break
    }
  }

  foreach point $points {
    lassign $point pin cell time
    if { $start ne "" && $decode eq "" && [regexp {^X(N)?OR} $cell] } {
      set decode [expr { $time - $start }]
    }
  }

  # Access side: from the output of the access register that drives the
  # macro's address to its pin at the macro.
  set access_points [path_points -to [get_pins -of_objects [get_cells $farthest] -filter "direction == input"]]
  set launch ""
  set arrive ""
  foreach point $access_points {
    lassign $point pin cell time
    if { $launch eq "" && [regexp {/(Q|QN)$} $pin] } {
      set launch $time
    }
    if { [string first $farthest $pin] == 0 } {
      set arrive $time
    }
  }
  set read_wire [expr { $start ne "" && $select ne "" ? $select - $start : "none" }]
  set access_wire [expr { $launch ne "" && $arrive ne "" ? $arrive - $launch : "none" }]
  puts [format "%d %s %.0f %s %s %s %s" $bank $farthest $distance $read_wire \
    [expr { $decode ne "" ? $decode : "none" }] $end $access_wire]
}
