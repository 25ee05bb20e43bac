// Miss status holding registers of one slice: primary and secondary misses, fills and installs.
module slc_mshr
  import slc_pkg::*;
#(
  parameter int unsigned NUM_PORTS  = 4,
  parameter int unsigned SLICE_BITS = 3,
  parameter int unsigned ENTRIES    = MSHRS,         // fewer only for proofs
  parameter int unsigned TARGETS    = MSHR_TARGETS   // a power of two
) (
  input  logic              clk_i,
  input  logic              rst_ni,         // slice reset, ahead of this unit's leaf

  // LOOKUP AT T1, ANSWER AT T2
  input  line_addr_t        lookup_line_i,
  input  logic [SET_W-1:0]  lookup_set_i,
  output mshr_cam_t         cam_o,

  // COMMIT
  // verilator lint_off UNUSEDSIGNAL
  input  commit_t           commit_i,   // fields for other units pass by
  // verilator lint_on UNUSEDSIGNAL

  // INSTALL
  output logic              install_valid_o,
  input  logic              install_ready_i,
  output install_req_t      install_o,
  output logic [ENTRIES-1:0] freed_o,

  // WRITE MERGE FROM THE DATA ARRAY QUEUE
  input  logic              merge_valid_i,
  output logic              merge_ready_o,
  input  logic [MSHR_W-1:0] merge_mshr_i,
  input  logic              merge_beat_i,
  input  beat_t             merge_i,

  // INSTALL READ BY THE DATA ARRAY
  input  logic              inst_rd_valid_i,
  output logic              inst_rd_ready_o,
  input  logic [MSHR_W-1:0] inst_rd_mshr_i,
  input  logic              inst_rd_beat_i,
  output logic              inst_rd_data_valid_o,
  output beat_t             inst_rd_data_o,

  // READ TARGET RESPONSES
  output logic              rsp_valid_o,
  input  logic              rsp_ready_i,
  output rd_rsp_t           rsp_o,

  // MEMORY
  output logic              fill_req_valid_o,
  input  logic              fill_req_ready_i,
  output fill_req_t         fill_req_o,
  input  logic              fill_valid_i,
  input  fill_beat_t        fill_i,

  output err_evt_t          err_evt_o,

  // FLUSH MARKS
  input  logic              flush_mark_i,
  input  flush_cmd_t        flush_sel_i,
  output logic [ENTRIES-1:0] mshr_marked_o
);

  `include "slc_assert.svh"

  localparam int unsigned CountW = $clog2(TARGETS + 1);
  localparam int unsigned TargetW = (TARGETS > 1) ? $clog2(TARGETS) : 1;
  localparam int unsigned EntryW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned OwedW = 6;  // merge beats owed, bounded by the write data buffer

  // Counted cycles from the last fill beat to retirement; see the retirement bound notes.
  localparam int unsigned RetireBound = ENTRIES * (BEATS * TARGETS + 1) + 8;

  // The fill queue holds at most one request per entry. A power of two lets the pointers wrap.
  localparam int unsigned FillDepth = 2 ** $clog2(ENTRIES + 1);

  typedef struct packed {
    line_addr_t        line;
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
  } error_place_t;

  // RESET LEAF
  logic rst_n;

  slc_rst_stage u_rst_stage (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // COMMIT DECODE
  logic             commit_alloc;
  logic             commit_rd_merge;
  logic             commit_wr_merge;
  logic             commit_install;
  logic             commit_write;
  logic             commit_names_entry;
  logic [OwedW-1:0] commit_beats;

  always_comb begin
    commit_alloc    = 1'b0;
    commit_rd_merge = 1'b0;
    commit_wr_merge = 1'b0;
    commit_install  = 1'b0;
    commit_write    = 1'b0;
    if (commit_i.valid) begin
      unique case (commit_i.outcome)
        OUT_RD_MISS, OUT_RD_MISS_NOALLOC: commit_alloc = 1'b1;
        OUT_WR_MISS_PARTIAL: begin
          commit_alloc = 1'b1;
          commit_write = 1'b1;
        end
        OUT_RD_MERGE: commit_rd_merge = 1'b1;
        OUT_WR_MERGE: begin
          commit_wr_merge = 1'b1;
          commit_write    = 1'b1;
        end
        OUT_INSTALL, OUT_INSTALL_DROP: commit_install = 1'b1;
        default: ;
      endcase
    end
  end

  // Only merges, installs and parks hold the release of the entry they name. Maintenance
  // commits carry a zero entry field, and a walker burst would otherwise hold entry 0 for a pass.
  assign commit_names_entry = commit_rd_merge || commit_wr_merge || commit_install ||
                              (commit_i.valid && commit_i.outcome == OUT_PARK);
  assign commit_beats = OwedW'(commit_i.beat_mask[0]) + OwedW'(commit_i.beat_mask[1]);

  // FILL REGISTER
  // Fill beats are registered on arrival and take the line buffer port in the next cycle.
  logic       fill_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  fill_beat_t fill_q;   // beats are counted, last is not needed
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= fill_valid_i;
    end
  end

  // Loads in every cycle and is used only behind fill_valid_q
  always_ff @(posedge clk_i) begin
    fill_q <= fill_i;
  end

  // LINE BUFFER PORT ARBITRATION
  // Fills take the read port first, then a landed install read, then merges and install reads
  // from the in-order data queue, then target responses. An install read that arrives with a
  // merge lands in a register and goes in the next cycle without a fill beat. Both readies are
  // registered and low while a fill beat or a landed read holds the port.
  logic              ready_q;
  logic              land_valid_q;
  logic [MSHR_W-1:0] land_entry_q;
  logic              land_beat_q;
  logic              inst_take;
  logic              inst_land;
  logic              land_go;
  logic              land_next;
  logic              fill_go;
  logic              merge_go;
  logic              inst_go;
  logic [MSHR_W-1:0] inst_entry;
  logic              inst_beat;
  logic              port_busy;
  logic              rsp_go;
  logic              rsp_free;
  logic              rsp_allowed;
  logic              retry_valid;
  logic [EntryW:0]   retry_addr;
  logic              retry_last;
  logic              retry_go;

  // The readies leave flops of their own, which synthesis would otherwise merge with the
  // internal copy that loads the port logic. All three are kept.
  logic merge_ready_port_q;
  logic inst_ready_port_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      merge_ready_port_q <= 1'b0;
    end else begin
      merge_ready_port_q <= !fill_valid_i && !land_next;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      inst_ready_port_q <= 1'b0;
    end else begin
      inst_ready_port_q <= !fill_valid_i && !land_next;
    end
  end

  assign merge_ready_o   = merge_ready_port_q;
  assign inst_rd_ready_o = inst_ready_port_q;

  assign inst_take = inst_rd_valid_i && ready_q;
  assign inst_land = inst_take && merge_valid_i;
  assign land_go   = land_valid_q && !fill_valid_q;
  assign land_next = inst_land || (land_valid_q && fill_valid_q);

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      land_valid_q <= 1'b0;
    end else begin
      ready_q      <= !fill_valid_i && !land_next;
      land_valid_q <= land_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inst_land) begin
      land_entry_q <= inst_rd_mshr_i;
      land_beat_q  <= inst_rd_beat_i;
    end
  end

  assign fill_go     = fill_valid_q;
  assign merge_go    = merge_valid_i && ready_q;
  assign inst_go     = (inst_take && !merge_valid_i) || land_go;
  assign inst_entry  = land_valid_q ? land_entry_q : inst_rd_mshr_i;
  assign inst_beat   = land_valid_q ? land_beat_q : inst_rd_beat_i;
  assign port_busy   = fill_valid_q || land_valid_q || merge_valid_i || inst_rd_valid_i;
  assign retry_go    = retry_valid && rsp_free && !port_busy;
  assign rsp_allowed = !retry_valid && rsp_free && !port_busy;

  // ENTRY STATE
  logic [ENTRIES-1:0]             valid;
  logic [ENTRIES-1:0]             open;
  logic [ENTRIES-1:0]             noalloc;
  logic [ENTRIES-1:0]             dirty;
  logic [ENTRIES-1:0]             error;
  logic [ENTRIES-1:0]             filled;
  logic [ENTRIES-1:0]             owed;
  logic [ENTRIES-1:0]             sent;
  logic [ENTRIES-1:0]             installed;
  logic [ENTRIES-1:0]             dropped;
  logic [ENTRIES-1:0]             inst_done;
  logic [ENTRIES-1:0][CountW-1:0] count;
  logic [ENTRIES-1:0]             answered;
  logic [ENTRIES-1:0]             freed;
  logic [ENTRIES-1:0]             retire;
  // verilator lint_off UNUSEDSIGNAL
  logic [CountW-1:0]              commit_count;   // a full list takes no target
  // verilator lint_on UNUSEDSIGNAL
  logic                           fill_complete;
  logic                           fill_failed;
  logic [MSHR_W-1:0]              access_entry;
  logic                           access_beat;
  logic                           access_touched;
  logic                           access_error;
  axi_resp_e                      access_error_resp;
  logic                           install_fire;
  logic                           install_request;
  logic                           install_held;
  logic [MSHR_W-1:0]              install_index;
  logic [ENTRIES-1:0]             rsp_pending;

  slc_mshr_state #(
    .ENTRIES(ENTRIES),
    .TARGETS(TARGETS),
    .OWED_W (OwedW)
  ) u_state (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .commit_index_i     (commit_i.mshr),
    .alloc_i            (commit_alloc),
    .alloc_noalloc_i    (commit_i.outcome == OUT_RD_MISS_NOALLOC),
    .write_i            (commit_write),
    .write_beats_i      (commit_beats),
    .rd_merge_i         (commit_rd_merge),
    .wr_merge_i         (commit_wr_merge),
    .install_i          (commit_install),
    .install_drop_i     (commit_i.outcome == OUT_INSTALL_DROP),
    .names_entry_i      (commit_names_entry),
    .commit_count_o     (commit_count),
    .fill_i             (fill_go),
    .fill_index_i       (fill_q.mshr),
    .fill_beat_i        (fill_q.beat),
    .fill_resp_i        (fill_q.resp),
    .merge_i            (merge_go),
    .merge_index_i      (merge_mshr_i),
    .merge_beat_i       (merge_beat_i),
    .inst_read_i        (inst_go),
    .inst_read_index_i  (inst_entry),
    .inst_read_beat_i   (inst_beat),
    .fill_complete_o    (fill_complete),
    .fill_failed_o      (fill_failed),
    .access_index_i     (access_entry),
    .access_beat_i      (access_beat),
    .access_touched_o   (access_touched),
    .access_error_o     (access_error),
    .access_error_resp_o(access_error_resp),
    .sent_i             (install_fire),
    .sent_index_i       (install_index),
    .answered_i         (answered & ~rsp_pending),
    .valid_o            (valid),
    .open_o             (open),
    .noalloc_o          (noalloc),
    .dirty_o            (dirty),
    .error_o            (error),
    .filled_o           (filled),
    .owed_o             (owed),
    .sent_o             (sent),
    .installed_o        (installed),
    .dropped_o          (dropped),
    .inst_done_o        (inst_done),
    .count_o            (count),
    .release_o          (freed),
    .retire_o           (retire)
  );

  assign freed_o = freed;

  // CAM
  logic [ENTRIES-1:0] has_reads;
  logic [ENTRIES-1:0] targets_full;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      has_reads[entry]    = count[entry] != '0;
      targets_full[entry] = count[entry] == CountW'(TARGETS);
    end
  end

  slc_mshr_cam #(
    .ENTRIES   (ENTRIES),
    .SLICE_BITS(SLICE_BITS)
  ) u_cam (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .alloc_i       (commit_alloc),
    .alloc_index_i (commit_i.mshr),
    .alloc_line_i  (commit_i.line),
    .alloc_way_i   (commit_i.way),
    .open_i        (open),
    .release_i     (freed),
    .noalloc_i     (noalloc),
    .has_reads_i   (has_reads),
    .targets_full_i(targets_full),
    .lookup_line_i (lookup_line_i),
    .lookup_set_i  (lookup_set_i),
    .cam_o         (cam_o)
  );

  // RESPONSE BEATS IN FLIGHT
  // A beat read for a target can still be dropped at the output and read again, so its entry
  // is not released while the beat is in the buffer access stage or waits for the retry.
  logic               rsp_access_q;
  logic [EntryW-1:0]  rsp_access_entry_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rsp_access_q       <= 1'b0;
      rsp_access_entry_q <= '0;
    end else begin
      rsp_access_q       <= rsp_go || retry_go;
      rsp_access_entry_q <= access_entry[EntryW-1:0];
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      rsp_pending[entry] = (rsp_access_q && rsp_access_entry_q == EntryW'(entry)) ||
                           (retry_valid && retry_addr[EntryW:1] == EntryW'(entry));
    end
  end

  // TARGETS
  logic                 rsp_beat;
  logic                 rsp_last;
  logic [MSHR_W-1:0]    rsp_entry;
  logic [PORT_W-1:0]    rsp_port;
  logic [RB_SLOT_W-1:0] rsp_slot;
  logic                 rsp_excl;

  slc_mshr_serve #(
    .ENTRIES(ENTRIES),
    .TARGETS(TARGETS)
  ) u_serve (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .add_i          ((commit_alloc && !commit_write) || commit_rd_merge),
    .add_entry_i    (commit_i.mshr),
    .add_index_i    (commit_alloc ? '0 : commit_count[TargetW-1:0]),
    .add_port_i     (commit_i.port),
    .add_slot_i     (commit_i.rb_slot),
    .add_excl_i     (commit_i.excl),
    .add_beat_mask_i(commit_i.beat_mask),
    .add_crit_beat_i(commit_i.crit_beat),
    .ready_i        (valid & filled & ~owed),
    .count_i        (count),
    .alloc_i        (commit_alloc),
    .alloc_entry_i  (commit_i.mshr),
    .answered_o     (answered),
    .go_allowed_i   (rsp_allowed),
    .go_o           (rsp_go),
    .entry_o        (rsp_entry),
    .beat_o         (rsp_beat),
    .last_o         (rsp_last),
    .port_o         (rsp_port),
    .slot_o         (rsp_slot),
    .excl_o         (rsp_excl)
  );

  // INSTALL
  // Merges still owed do not hold the install back. The data array performs them ahead of the
  // install reads because its op queue is in commit order, and waiting for them would let a
  // stream of write merges starve the install.
  slc_mshr_install #(
    .ENTRIES(ENTRIES)
  ) u_install (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .alloc_i      (commit_alloc),
    .alloc_index_i(commit_i.mshr),
    .alloc_line_i (commit_i.line),
    .alloc_set_i  (commit_i.set),
    .alloc_way_i  (commit_i.way),
    .alloc_part_i (commit_i.part),
    .requests_i   (valid & ~noalloc & filled & ~sent),
    .dirty_i      (dirty),
    .error_i      (error),
    .write_i      (commit_write),
    .write_index_i(commit_i.mshr),
    .valid_o      (install_valid_o),
    .ready_i      (install_ready_i),
    .install_o    (install_o),
    .fire_o       (install_fire),
    .request_o    (install_request),
    .request_index_o(install_index),
    .held_o       (install_held)
  );

  // FILL REQUESTS
  fill_req_t                      fill_push;
  logic [$clog2(FillDepth)-1:0]   fill_count;

  assign fill_push = '{
      line: commit_i.line,
      crit_beat: commit_write ? 1'b0 : commit_i.crit_beat,
      mshr: commit_i.mshr
    };

  slc_mshr_fill_queue #(
    .DEPTH(FillDepth)
  ) u_fill_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .push_i     (commit_alloc),
    .push_req_i (fill_push),
    .req_valid_o(fill_req_valid_o),
    .req_ready_i(fill_req_ready_i),
    .req_o      (fill_req_o),
    .count_o    (fill_count)
  );

  // FILL ERROR EVENT
  // The place of the filling entry is read with every fill beat and used in the next cycle.
  logic         err_valid_q;
  error_place_t alloc_place;
  error_place_t error_place;

  assign alloc_place = '{line: commit_i.line, set: commit_i.set, way: commit_i.way};

  slc_ram_1r1w #(
    .WIDTH($bits(error_place_t)),
    .DEPTH(ENTRIES),
    .MACRO(1'b1)
  ) u_error_place (
    .clk_i  (clk_i),
    .we_i   (commit_alloc),
    .waddr_i(commit_i.mshr[EntryW-1:0]),
    .wdata_i(alloc_place),
    .re_i   (fill_valid_q),
    .raddr_i(fill_q.mshr[EntryW-1:0]),
    .rdata_o(error_place)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= fill_valid_q && fill_complete && fill_failed;
    end
  end

  // The event leaves a register, a cycle after the place is read.
  err_evt_t err_evt_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      err_evt_q <= '0;
    end else begin
      err_evt_q <= '0;
      if (err_valid_q) begin
        err_evt_q.valid <= 1'b1;
        err_evt_q.kind  <= ERR_FILL;
        err_evt_q.set   <= error_place.set;
        err_evt_q.way   <= error_place.way;
        err_evt_q.line  <= error_place.line;
      end
    end
  end

  assign err_evt_o = err_evt_q;

  // FLUSH MARKS
  // An entry whose install op the tag pipeline has taken by the mark cycle is left out. That op
  // is ahead of every sweep step in the pipeline, so the sweep finds its line in the tag array.
  // An allocation committed in the mark cycle is a candidate, because its tag is already in the
  // set as fill-pending and the sweep would pass it by.
  logic [ENTRIES-1:0] mark_candidates;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      mark_candidates[entry] =
          (open[entry] && !noalloc[entry] && !sent[entry] &&
           !(install_fire && install_index == MSHR_W'(entry))) ||
          (commit_alloc && commit_i.mshr == MSHR_W'(entry) &&
           commit_i.outcome != OUT_RD_MISS_NOALLOC);
    end
  end

  slc_mshr_mark #(
    .ENTRIES(ENTRIES)
  ) u_mark (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .flush_mark_i   (flush_mark_i),
    .flush_sel_i    (flush_sel_i),
    .candidates_i   (mark_candidates),
    .alloc_i        (commit_alloc),
    .alloc_index_i  (commit_i.mshr),
    .alloc_line_i   (commit_i.line),
    .alloc_way_i    (commit_i.way),
    .alloc_part_i   (commit_i.part),
    .request_i      (install_request),
    .request_index_i(install_index),
    .install_i      (commit_install),
    .install_index_i(commit_i.mshr),
    .retire_i       (retire),
    .marked_o       (mshr_marked_o)
  );

  // LINE BUFFER ACCESS
  logic [BEAT_W-1:0]         access_data;
  logic [WORDS_PER_BEAT-1:0] access_poison;

  always_comb begin
    access_entry  = rsp_entry;
    access_beat   = rsp_beat;
    access_data   = fill_q.data;
    access_poison = fill_q.poison;
    if (fill_go) begin
      access_entry = fill_q.mshr;
      access_beat  = fill_q.beat;
    end else if (merge_go) begin
      access_entry  = merge_mshr_i;
      access_beat   = merge_beat_i;
      access_data   = merge_i.data;
      access_poison = merge_i.poison;
    end else if (inst_go) begin
      access_entry = inst_entry;
      access_beat  = inst_beat;
    end else if (retry_valid) begin
      access_entry = MSHR_W'(retry_addr[EntryW:1]);
      access_beat  = retry_addr[0];
    end
  end

  slc_mshr_buf #(
    .ENTRIES(ENTRIES)
  ) u_buf (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .valid_i      (fill_go || merge_go || inst_go || rsp_go || retry_go),
    .fill_i       (fill_go),
    .merge_i      (merge_go),
    .install_i    (inst_go),
    .retry_i      (retry_go),
    .addr_i       ({access_entry[EntryW-1:0], access_beat}),
    .touched_i    (access_touched),
    .error_i      (access_error),
    .error_resp_i (access_error_resp),
    .last_i       (retry_valid ? retry_last : rsp_last),
    .data_i       (access_data),
    .strb_i       (merge_i.strb),
    .poison_i     (access_poison),
    .port_i       (rsp_port),
    .slot_i       (rsp_slot),
    .excl_i       (rsp_excl),
    .rsp_free_o   (rsp_free),
    .retry_valid_o(retry_valid),
    .retry_addr_o (retry_addr),
    .retry_last_o (retry_last),
    .rsp_valid_o  (rsp_valid_o),
    .rsp_ready_i  (rsp_ready_i),
    .rsp_o        (rsp_o),
    .inst_valid_o (inst_rd_data_valid_o),
    .inst_o       (inst_rd_data_o)
  );

  // ASSERTIONS
  // The proofs read the design with SYNTHESIS set, so the checks that they share with the
  // testbenches are kept under their own define.
`ifdef FORMAL
  `define SLC_MSHR_CHECKS
`elsif SYNTHESIS
`else
  `define SLC_MSHR_CHECKS
`endif

`ifdef SLC_MSHR_CHECKS
  logic [ENTRIES-1:0] at_commit;
  logic [ENTRIES-1:0] age_over;
  logic               rsp_held;
  logic               port_taken;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      at_commit[entry] = commit_i.mshr == MSHR_W'(entry);
    end
  end

  assign rsp_held   = rsp_valid_o && !rsp_ready_i;
  assign port_taken = port_busy;

  // RETIREMENT BOUND
  // Cycles are counted from the last fill beat, leaving out those in which the entry waits on
  // the outside: merge data owed, the response output held or a beat that it dropped read
  // again, the line buffer port taken by a fill, merge or install read, the selected install
  // request held, the install op in the tag pipeline or awaiting its reads by the data array,
  // and a commit that names the entry.
  localparam int unsigned AgeW = $clog2(RetireBound + 2);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_bound
    logic [AgeW-1:0] age_q;
    logic            waiting;

    assign waiting = owed[entry] || rsp_held || retry_go || port_taken ||
                     install_held ||
                     (sent[entry] && !installed[entry]) ||
                     (installed[entry] && !dropped[entry] && !inst_done[entry]) ||
                     (commit_names_entry && at_commit[entry]);

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        age_q <= '0;
      end else if (!valid[entry] || !filled[entry]) begin
        age_q <= '0;
      end else if (!waiting && age_q <= AgeW'(RetireBound)) begin
        age_q <= age_q + 1'b1;
      end
    end

    assign age_over[entry] = age_q > AgeW'(RetireBound);
  end
`endif

`ifndef SYNTHESIS
  // verilog_format: off
  `SLC_ASSERT(retire_bound_a, age_over == '0)
  `SLC_ASSERT(alloc_in_range_a, commit_alloc |-> 32'(commit_i.mshr) < ENTRIES)
  `SLC_ASSERT(marked_valid_a, (mshr_marked_o & ~valid) == '0)
  `SLC_ASSERT(fill_count_a, 32'(fill_count) <= $countones(valid))
  `SLC_ASSERT(alloc_set_a, commit_alloc |-> commit_i.set == set_of(commit_i.line, SLICE_BITS))
  `SLC_ASSERT(target_port_a, commit_rd_merge |-> 32'(commit_i.port) < NUM_PORTS)
  // verilog_format: on
`endif

`ifdef FORMAL
  // The interface rules on the inputs are assumed in slc_mshr_state and slc_mshr_cam
  always_comb begin
    if (rst_n) begin
      assume (!commit_i.valid || 32'(commit_i.mshr) < ENTRIES);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      retire_bound_p : assert (age_over == '0);
    end
  end
`endif

`ifdef SLC_MSHR_CHECKS
  `undef SLC_MSHR_CHECKS
`endif

endmodule
