# NETLIST AND CONSTRAINTS
foreach lib $::env(SLC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SLC_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SLC_PNR_DIR)/unit.sdc

# Resets are unbuffered before placement, so only data pins are timed, as in
# syn/sta.tcl.
set sta_recovery_removal_checks_enabled 0
set_cmd_units -time ps

# Bit indices and the cell type that Yosys appends to a flop name are dropped,
# so that a bus or a register is one line of the report.
proc base {name} {
  regsub -all {\$_[A-Za-z0-9_]+_} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

proc slack_of {path} {
  set slack [get_property $path slack]
  if {![string is double -strict $slack] || abs($slack) > 1e20} {
    return none
  }
  return [format %.1f $slack]
}

proc worse {old new} {
  if {$old eq "" || ($new ne "none" && ($old eq "none" || $new < $old))} {
    return $new
  }
  return $old
}

# Adds a path to a table of start and end groups: bits and worst slack.
proc tally {table_name start end slack} {
  upvar $table_name table
  set key [list [base $start] [base $end]]
  if {[dict exists $table $key]} {
    lassign [dict get $table $key] bits worst
    dict set table $key [list [expr {$bits + 1}] [worse $worst $slack]]
  } else {
    dict set table $key [list 1 $slack]
  }
}

proc write_table {out kind table} {
  foreach key [lsort [dict keys $table]] {
    lassign $key start end
    lassign [dict get $table $key] bits slack
    puts $out "$kind $start $end $bits $slack"
  }
}

set report $::env(SLC_BOUNDARY_REPORT)
set out [open $report.part w]

# INPUT TO OUTPUT
# Every output bit that some input reaches within the cycle, timed or not,
# filed under each input bus that reaches it.
set inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ne "clk_i"} {
    dict lappend inputs [base $name] $port
  }
}

set reached [dict create]
set through [dict create]
dict for {name ports} $inputs {
  foreach path [find_timing_paths -path_delay max -from $ports -to [all_outputs] -unconstrained \
                  -group_path_count 1000000 -endpoint_path_count 1] {
    set end [get_full_name [get_property $path endpoint]]
    dict set reached $end 1
    tally through $name $end [slack_of $path]
  }
}
puts $out "outputs [dict size $reached]"
write_table $out inout $through

# SETUP
# Failing endpoints, each under the start of its worst path
set failing [dict create]
foreach path [find_timing_paths -path_delay max -slack_max 0 -group_path_count 1000000 \
                -endpoint_path_count 1] {
  set slack [slack_of $path]
  if {$slack ne "none" && $slack < 0} {
    tally failing [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]] $slack
  }
}
write_table $out setup $failing

set worst [expr {[sta::worst_slack_cmd max] * 1e12}]
puts $out "wns [expr {abs($worst) > 1e20 ? "none" : [format %.1f $worst]}]"
puts $out end
close $out
file rename -force $report.part $report
