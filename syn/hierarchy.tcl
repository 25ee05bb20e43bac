# KEPT UNITS
# With --keep-hierarchy the slang front end names each instance's module after
# its path (slc_slice$slc_top_slc8.u_top.g_slice[0].u_slice), so the kept units
# are matched by that prefix.
foreach unit $::env(SLC_KEEP_MODULES) {
  select -assert-min 1 "$unit\$*"
  setattr -mod -set keep_hierarchy 1 "$unit\$*"
}

# SHARED UNITS
# Every instance of a shared unit gets its own copy of the module tree. A copy
# that matches the first one line for line is replaced by it, so the unit is
# synthesized once. Path names and the numbers of internal names are left out
# of the comparison, and a copy that differs in anything else stops the run.
proc subtree_text {modules path first} {
  set text ""
  foreach module [lsort $modules] {
    set owner [string range $module [expr {[string first \$ $module] + 1}] end]
    if {$owner ne $path && [string first "$path." $owner] != 0} {
      continue
    }
    set dump $::env(SLC_DUMP_DIR)/subtree.il
    select -module $module
    write_rtlil -selected $dump
    select -clear
    set channel [open $dump r]
    regsub -all {\$[0-9]+} [string map [list $path $first] [read $channel]] {$} body
    append text $body
    close $channel
  }
  return $text
}

set all_modules [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]
foreach unit $::env(SLC_SHARED_MODULES) {
  set copies [lsort [lsearch -all -inline -glob $all_modules "$unit\$*"]]
  set first [lindex $copies 0]
  set first_path [string range $first [expr {[string length $unit] + 1}] end]
  set reference [subtree_text $all_modules $first_path $first_path]
  foreach copy [lrange $copies 1 end] {
    set path [string range $copy [expr {[string length $unit] + 1}] end]
    if {[subtree_text $all_modules $path $first_path] ne $reference} {
      error "$copy differs from $first, so it cannot share its netlist"
    }
    chtype -map $copy $first
  }
  puts "shared $unit: [llength $copies] instances of $first"
}
hierarchy -top $::env(DESIGN_NAME)
