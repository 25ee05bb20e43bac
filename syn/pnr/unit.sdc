# 600 MHz, times in ps
set clock_period 1667
set io_latency 250

# I/O CLOCK
# The flops on the far side of a port hang on the same depth of clock tree as
# the flops inside, so the port delays count from the clock's arrival at one
# flop of the unit. Any leaf serves, because the tree holds its leaves within
# its skew, and the arrival follows the tree at each corner. A virtual clock
# with a fixed latency cannot do that: with the slow corner's 250 ps on it,
# every flop output failed hold by about 90 ps at the fast corner. Before
# clock tree synthesis the arrival is zero on both sides. A block with no
# flop of its own keeps a virtual clock with the 250 ps estimate.
create_clock -name clk -period $clock_period [get_ports clk_i]
create_clock -name clk_io -period $clock_period
set_clock_latency -source $io_latency [get_clocks clk_io]
set io_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
if { $io_reference eq "" } {
  set io_clock [list -clock clk_io]
} else {
  set io_clock [list -clock clk -reference_pin $io_reference]
}

# SOURCE TIMES
# Time after the clock edge at which a unit's output is valid at its own
# pin. Every output between blocks leaves a flop, with at most a gate or a
# 2:1 select after it. A flop with its output buffer is 200 ps at the slow
# corner. An asynchronous-reset flop, its output inverter and the output
# buffer took 167 ps on the routed MSHRs, and 33 ps cover a launch leaf that
# is late against the reference leaf. The routed blocks' trees showed 26 ps
# (registers) to 84 ps (MSHRs, with macros) of skew. Both ends of a channel
# use this figure.
# An output read straight from a RAM macro has the macro's access and its
# select, 600 ps.
set flop  200
set macro 600

# WIRES
# Repeated wire at the slow corner costs about 1.4 ps per um. Units of the
# slc2 slice are placed as five regions: the data unit along the bottom, the
# MSHRs, the tag pipeline and the write-backs side by side above it, and the
# glue above the tag pipeline, at the crossbar side of the slice. Regions
# that share an edge or a corner are near (100 um of wire), and the glue and
# the data unit, with the tag pipeline between them, are far (320 um). A
# top-level unit is 430 um from the slice region it talks to. A reset stage
# flop sits next to the unit it drives. The slc8 units come out within 10 um
# of their slc2 size on the same dies and utilizations, so the same regions
# and wires serve both variants. The glue meets the MSHRs and the
# write-backs only at a corner, and the pins of those channels come out
# about 204 um and 475 um apart on the slc2 slice floorplan, so those two
# channels have wires of their own.
set near  150
set far   450
set top   600
set local 50
set glue_mshr 300
set glue_wb   670

# PORTS OUTSIDE THE CACHE
# The AXI and APB ports of the cache are budgeted a third of the period on
# the far side, since the system around the cache is not laid out here.
set external [expr { $clock_period / 3 }]

# MINIMUM DELAYS
# The fastest input is a flop at the fast corner with no wire. An output may
# feed a flop right at the receiving pin, so it must stay stable past the
# edge for that flop's hold time (15 ps at the fast corner) and the skew
# between the two units' trees (25 ps). SDC takes that as a negative minimum
# output delay.
set input_min 15
set output_min -40

# BUDGETS
# An input gets the time its source needs plus the wire. An output is given
# the period less its own source time, which leaves the wire and the logic
# behind it in the receiving unit. With the same source time on both sides,
# the two unit runs of a channel together cover the assembled path.
proc input_budget {names source wire} {
  global budget
  foreach name $names {
    dict set budget in $name [expr { $source + $wire }]
  }
}

proc output_budget {names source} {
  global budget clock_period
  foreach name $names {
    dict set budget out $name [expr { $clock_period - $source }]
  }
}

set budget [dict create in {} out {}]
input_budget rst_ni $flop $local

switch -glob $::env(DESIGN_NAME) {
  slc_data {
    # commit record, read hit launch and read-ahead flag from the tag
    # pipeline's flops
    input_budget {commit_i launch_i read_ahead_i} $flop $near
    # write beats and response credits from the glue, across the tag
    # pipeline
    input_budget {wdb_we_i wdb_slot_i wdb_beat_i wdb_i} $flop $far
    input_budget {rsp_credit_i rsp_hold_i} $flop $far
    # MSHR readies and install read words, write-back ready, tag pipeline
    # ready
    input_budget {merge_ready_i inst_rd_ready_i inst_rd_data_valid_i inst_rd_data_i} $flop $near
    input_budget {wr_ready_i rcw_ready_i} $flop $near
    output_budget {data_ready_o rcw_valid_o rcw_o release_valid_o release_slot_o release_port_o
      rsp_valid_o rsp_o err_evt_o idle_o merge_valid_o merge_mshr_o merge_beat_o merge_o
      inst_rd_valid_o inst_rd_mshr_o inst_rd_beat_o wr_valid_o wr_wb_o wr_beat_o} $flop
    # the write-around word is read from the write data buffer
    output_budget wr_o $macro
  }
  slc_mshr {
    # lookup from the tag pipeline's T2 register, commits from T4
    input_budget {lookup_line_i lookup_set_i commit_i install_ready_i} $flop $near
    # data unit
    input_budget {merge_valid_i merge_mshr_i merge_beat_i merge_i inst_rd_valid_i inst_rd_mshr_i
      inst_rd_beat_i} $flop $near
    # glue, at a corner
    input_budget {rsp_ready_i flush_mark_i flush_sel_i} $flop $glue_mshr
    # memory port
    input_budget {fill_req_ready_i fill_valid_i fill_i} $flop $top
    output_budget {cam_o install_valid_o install_o freed_o merge_ready_o inst_rd_ready_o
      inst_rd_data_valid_o inst_rd_data_o rsp_valid_o rsp_o err_evt_o mshr_marked_o
      fill_req_valid_o fill_req_o} $flop
  }
  slc_wb {
    input_budget {lookup_line_i commit_i} $flop $near
    # line words from the data unit, the write-around word from its write
    # data buffer
    input_budget {wr_valid_i wr_wb_i wr_beat_i} $flop $near
    input_budget wr_i $macro $near
    # glue, at a corner
    input_budget rsp_ready_i $flop $glue_wb
    # memory port
    input_budget {wb_ready_i wb_ack_valid_i wb_ack_i} $flop $top
    output_budget {cam_o freed_o wr_ready_o rsp_valid_o err_evt_o wb_busy_o wb_valid_o wb_o} $flop
    # forwarded beats are read from the line buffer
    output_budget rsp_o $macro
  }
  slc_tagpipe {
    # the slice index is tied off in the slice
    input_budget slice_index_i $flop $local
    # glue
    input_budget {req_valid_i req_i req_fields_i maint_valid_i maint_i maint_keeper_i flush_sel_i
      flush_wait_i init_done_i} $flop $near
    # MSHRs, write-backs and data unit
    input_budget {install_valid_i install_i mshr_cam_i wb_cam_i mshr_freed_i wb_freed_i} $flop $near
    input_budget {rcw_valid_i rcw_i data_ready_i} $flop $near
    # partition tables are a registered broadcast
    input_budget tables_i $flop $top
    output_budget {lookup_line_o lookup_set_o lookup_valid_o commit_o launch_o read_ahead_o
      req_ready_o install_ready_o rcw_ready_o maint_ready_o ack_valid_o ack_o err_evt_o pass_start_o occ_evt_o
      grant_flush_o} $flop
  }
  slc_slice_glue {
    # crossbar
    input_budget {rd_req_valid_i rd_req_i wr_valid_i wr_i rd_rsp_ready_i wr_ack_ready_i} $flop $top
    output_budget {rd_credit_o wr_credit_o rd_rsp_valid_o rd_rsp_o wr_ack_valid_o wr_ack_o} $flop
    # tag pipeline
    input_budget {commit_i req_ready_i maint_ready_i ack_valid_i ack_i flush_grant_i} $flop $near
    # data unit, across the tag pipeline, and the error events of every
    # unit, the data unit's the farthest
    input_budget {release_valid_i release_slot_i release_port_i data_rsp_valid_i data_rsp_i
      err_evt_i} $flop $far
    # MSHRs and write-backs, each at a corner, with the forwarded beats read
    # from the write-back line buffer
    input_budget {mshr_rsp_valid_i mshr_rsp_i mshr_marked_i} $flop $glue_mshr
    input_budget {wb_rsp_valid_i wb_busy_i} $flop $glue_wb
    input_budget wb_rsp_i $macro $glue_wb
    # registers
    input_budget {flush_i walk_cfg_i} $flop $top
    output_budget {req_valid_o req_o req_fields_o maint_valid_o maint_o maint_keeper_o
      init_done_o flush_sel_o flush_mark_o flush_wait_o mshr_rsp_ready_o wb_rsp_ready_o
      wdb_we_o wdb_slot_o wdb_beat_o wdb_o data_credit_o data_hold_o err_evt_o err_lost_o
      flush_done_o walk_late_o} $flop
  }
  slc_port {
    # AXI slave ports
    input_budget {awvalid_i awid_i awaddr_i awlen_i awsize_i awburst_i awlock_i awcache_i
      awprot_i awqos_i awregion_i awuser_i wvalid_i wdata_i wstrb_i wlast_i wuser_i bready_i
      arvalid_i arid_i araddr_i arlen_i arsize_i arburst_i arlock_i arcache_i arprot_i arqos_i
      arregion_i aruser_i rready_i} $external 0
    output_budget {awready_o wready_o bvalid_o bid_o bresp_o arready_o rvalid_o rid_o rdata_o
      rresp_o rlast_o ruser_o} [expr { $clock_period - $external }]
    # crossbar, next to the port
    input_budget {rd_req_ready_i wr_ready_i rd_rsp_valid_i rd_rsp_i wr_ack_valid_i wr_ack_i} \
      $flop $near
    output_budget {rd_req_valid_o rd_req_o rd_req_slice_o wr_valid_o wr_o wr_slice_o} $flop
    # init done register of the top level
    input_budget enable_i $flop $top
  }
  slc_xbar - slc_xbar_req - slc_xbar_rsp {
    # The slc8 crossbar is laid out as its request and response switches,
    # and each part takes the groups of its own ports.
    set request {port_rd_valid_i port_rd_i port_rd_slice_i port_wr_valid_i port_wr_i port_wr_slice_i
      port_rd_ready_o port_wr_ready_o slice_rd_valid_o slice_rd_o slice_wr_valid_o slice_wr_o
      slice_rd_credit_i slice_wr_credit_i}
    set response {port_rsp_valid_o port_rsp_o port_ack_valid_o port_ack_o slice_rsp_valid_i
      slice_rsp_i slice_ack_valid_i slice_ack_i slice_rsp_ready_o slice_ack_ready_o}
    switch $::env(DESIGN_NAME) {
      slc_xbar_req { set own $request }
      slc_xbar_rsp { set own $response }
      default { set own [concat $request $response] }
    }
    # request ports, next to the crossbar
    input_budget [lsearch -all -inline -glob $own port_*_i] $flop $near
    output_budget [lsearch -all -inline -glob $own port_*_o] $flop
    # slice glue
    input_budget [lsearch -all -inline -glob $own slice_*_i] $flop $top
    output_budget [lsearch -all -inline -glob $own slice_*_o] $flop
  }
  slc_mem {
    # MSHRs and write-backs of the slices
    input_budget {fill_req_valid_i fill_req_i wb_valid_i wb_i} $flop $top
    output_budget {fill_valid_o fill_o wb_ack_valid_o wb_ack_o fill_req_ready_o wb_ready_o} $flop
    # AXI master port
    input_budget {awready_i wready_i bvalid_i bid_i bresp_i arready_i rvalid_i rid_i rdata_i
      rresp_i rlast_i ruser_i} $external 0
    output_budget {awvalid_o awid_o awaddr_o awlen_o awsize_o awburst_o wvalid_o wdata_o
      wstrb_o wlast_o wuser_o bready_o arvalid_o arid_o araddr_o arlen_o arsize_o arburst_o
      rready_o} [expr { $clock_period - $external }]
  }
  slc_part_csr {
    # APB port and interrupt
    input_budget {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i} \
      $external 0
    output_budget {prdata_o pready_o pslverr_o irq_o} [expr { $clock_period - $external }]
    # tag pipelines and glue of the slices, and the init done register of
    # the top level
    input_budget {pass_start_i occ_evt_i walk_late_i err_evt_i err_lost_i flush_done_i
      init_done_i} $flop $top
    output_budget {tables_o flush_o walk_cfg_o} $flop
  }
  slc_slice {
    # the slice assembled from its units keeps their budgets towards the top
    # level
    input_budget slice_index_i $flop $local
    input_budget {rd_req_valid_i rd_req_i wr_valid_i wr_i rd_rsp_ready_i wr_ack_ready_i
      fill_req_ready_i fill_valid_i fill_i wb_ack_valid_i wb_ack_i wb_ready_i tables_i flush_i
      walk_cfg_i} $flop $top
    output_budget {rd_credit_o wr_credit_o rd_rsp_valid_o rd_rsp_o wr_ack_valid_o wr_ack_o
      fill_req_valid_o fill_req_o wb_valid_o wb_o occ_evt_o err_evt_o flush_done_o walk_late_o
      pass_start_o err_lost_o init_done_o} $flop
  }
  default {
    error "no port budget for $::env(DESIGN_NAME)"
  }
}

# PORT DELAYS
# Every port but the clock must fall in exactly one group, so that a port
# added to a unit cannot go untimed.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [lsearch -inline -all -not -exact \
  [all_inputs] [get_ports clk_i]]

foreach direction {in out} {
  set ports [expr { $direction eq "in" ? [all_inputs] : [all_outputs] }]
  set used [dict create]
  foreach port $ports {
    set name [get_full_name $port]
    if { $name eq "clk_i" } {
      continue
    }
    regsub {\[[0-9]+\]$} $name {} base
    if { ![dict exists $budget $direction $base] } {
      error "port $name has no budget"
    }
    dict set used $base 1
    set max [dict get $budget $direction $base]
    if { $direction eq "in" } {
      set_input_delay {*}$io_clock -max $max $port
      set_input_delay {*}$io_clock -min $input_min $port
    } else {
      set_output_delay {*}$io_clock -max $max $port
      set_output_delay {*}$io_clock -min $output_min $port
    }
  }
  foreach base [dict keys [dict get $budget $direction]] {
    if { ![dict exists $used $base] } {
      error "budget for $base, which is no port of $::env(DESIGN_NAME)"
    }
  }
}
