yosys -import

# UNIT ABSTRACTS
foreach lib $::env(SLC_UNIT_LIBS) {
  read_liberty -lib $lib
}

# SLICE
# The units are black boxes that match their abstracts by name, so the
# parameters that the slice gives them are dropped.
set units {slc_data slc_mshr slc_wb slc_tagpipe slc_slice_glue}
set args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top slc_slice]
foreach dir $::env(SLC_INCLUDE_DIRS) {
  lappend args -I$dir
}
foreach {key value} $::env(SLC_SLICE_PARAMS) {
  lappend args -G $key=$value
}
foreach unit $units {
  lappend args --blackboxed-module $unit
}
read_slang {*}$args {*}$::env(SLC_VERILOG_FILES)
set dump $::env(SLC_SLICE_NETLIST).il
write_rtlil $dump
set file [open $dump]
set unset {}
foreach name [lsort -unique [regexp -all -inline -line {^\s+parameter \\(\S+) } [read $file]]] {
  if {![string match "*parameter*" $name]} {
    lappend unset -unset $name
  }
}
close $file
setparam {*}$unset t:slc_*
hierarchy -check -top slc_slice
opt_clean -purge

# The slice holds its units and wires only.
select -assert-none slc_slice/t:\$*
check -assert

# CONSTANTS AND FEEDTHROUGHS
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
write_verilog -noattr -noexpr -nohex -nodec $::env(SLC_SLICE_NETLIST)
