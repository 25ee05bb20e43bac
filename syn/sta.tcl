# NETLIST AND CONSTRAINTS
foreach lib $::env(SLC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SLC_NETLIST)
link_design $::env(SLC_TOP)
read_sdc $::env(SLC_SDC)

# Resets are unbuffered before placement, so the recovery and removal checks
# on the reset pins are left out and only data pins are timed.
set sta_recovery_removal_checks_enabled 0
set_cmd_units -time ps

set out [open $::env(SLC_STA_RESULT) w]

proc instance_of {pin} {
  set name [get_full_name $pin]
  set cut [string last / $name]
  if {$cut < 0} {
    return ""
  }
  return [string range $name 0 [expr {$cut - 1}]]
}

# Cells between the launching and the capturing flop, port or macro
proc logic_depth {path} {
  set cells {}
  foreach point [get_property $path points] {
    set cell [instance_of [get_property $point pin]]
    if {$cell ne "" && [lsearch -exact $cells $cell] < 0} {
      lappend cells $cell
    }
  }
  set ends {}
  foreach pin [list [get_property $path startpoint] [get_property $path endpoint]] {
    set cell [instance_of $pin]
    if {$cell ne ""} {
      lappend ends $cell
    }
  }
  return [expr {[llength $cells] - [llength [lsort -unique $ends]]}]
}

proc ps {seconds} {
  return [format %.0f [expr {$seconds * 1e12}]]
}

# WHOLE DESIGN
puts $out "wns [ps [sta::worst_slack_cmd max]]"
puts $out "tns [ps [sta::total_negative_slack_cmd max]]"
puts $out "endpoints [llength [find_timing_paths -path_delay max -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1]]"

# WORST PATH PER KEPT INSTANCE
# Paths are filed under the instance that holds their endpoint.
set groups {}
foreach instance [get_cells -hierarchical -filter "is_hierarchical == 1" *] {
  set name [get_full_name $instance]
  set module [lindex [split [get_property $instance ref_name] \$] 0]
  lappend groups [list $module $name [get_cells -quiet -filter "is_hierarchical == 0" $name/*]]
}
lappend groups [list top "" [concat [get_cells -quiet -filter "is_hierarchical == 0" *] [all_outputs]]]

foreach group $groups {
  lassign $group module name ends
  if {[llength $ends] == 0} {
    continue
  }
  foreach path [find_timing_paths -path_delay max -to $ends -group_path_count 1 -endpoint_path_count 1] {
    puts $out "path $module [format %.0f [get_property $path slack]] [logic_depth $path]\
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]"
  }
}

# WORST ENDPOINTS
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 -format end \
  > $::env(SLC_STA_ENDPOINTS)
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {fanout} \
  > $::env(SLC_STA_PATHS)

close $out
