// Miss status holding registers of one slice: primary and secondary misses, fills and installs.
module slc_mshr
  import slc_pkg::*;
#(
  parameter int unsigned NUM_PORTS  = 4,
  parameter int unsigned SLICE_BITS = 3
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  // LOOKUP AT T1
  input  line_addr_t        lookup_line_i,
  input  logic [SET_W-1:0]  lookup_set_i,
  output mshr_cam_t         cam_o,
  output logic              free_valid_o,
  output logic [MSHR_W-1:0] free_index_o,

  // COMMIT
  // verilator lint_off UNUSEDSIGNAL
  input  commit_t           commit_i,   // fields for other units pass by
  // verilator lint_on UNUSEDSIGNAL

  // INSTALL
  output logic              install_valid_o,
  input  logic              install_ready_i,
  output install_req_t      install_o,
  output logic [MSHRS-1:0]  freed_o,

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
  // verilator lint_off UNUSEDSIGNAL
  input  fill_beat_t        fill_i,     // beats are counted, last is not needed
  // verilator lint_on UNUSEDSIGNAL

  output err_evt_t          err_evt_o,

  // FLUSH MARKS
  input  logic              flush_mark_i,
  input  flush_cmd_t        flush_sel_i,
  output logic [MSHRS-1:0]  mshr_marked_o
);

  `include "slc_assert.svh"

  localparam int unsigned CountW = $clog2(MSHR_TARGETS + 1);
  localparam int unsigned TargetW = $clog2(MSHR_TARGETS);
  localparam int unsigned OwedW = 6;  // merge beats owed, bounded by the write data buffer

  // Counted cycles from the last fill beat to retirement; see the retirement bound notes.
  localparam int unsigned RetireBound = MSHRS * (BEATS * MSHR_TARGETS + 1) + 8;

  // The fill queue holds at most one request per entry. A power of two lets the pointers wrap.
  localparam int unsigned FillDepth = 32;
  localparam int unsigned FillPtrW = $clog2(FillDepth);

  typedef struct packed {
    logic [PORT_W-1:0]    port;
    logic [RB_SLOT_W-1:0] slot;
    logic                 excl;
  } target_t;

  typedef struct packed {
    line_addr_t        line;
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [PART_W-1:0] part;
  } place_t;

  // ENTRY STATE
  logic       [MSHRS-1:0]              valid_q;
  logic       [MSHRS-1:0]              open_q;         // matchable by the CAM, implies valid
  logic       [MSHRS-1:0]              noalloc_q;
  logic       [MSHRS-1:0]              dirty_q;        // writes merged
  logic       [MSHRS-1:0]              error_q;        // fill answered with an error
  axi_resp_e  [MSHRS-1:0]              error_resp_q;
  logic       [MSHRS-1:0][BEATS-1:0]   filled_q;
  logic       [MSHRS-1:0][BEATS-1:0]   touched_q;      // line buffer beat written since allocation
  logic       [MSHRS-1:0][OwedW-1:0]   owed_q;
  logic       [MSHRS-1:0][CountW-1:0]  count_q;        // read targets
  logic       [MSHRS-1:0][CountW-1:0]  served_q;       // read targets answered
  logic       [MSHRS-1:0]              second_q;       // next response beat is the second of its target
  logic       [MSHRS-1:0]              sent_q;         // install op taken by the tag pipeline
  logic       [MSHRS-1:0]              installed_q;    // install committed
  logic       [MSHRS-1:0]              dropped_q;      // install committed as a drop
  logic       [MSHRS-1:0][BEATS-1:0]   inst_read_q;

  // Compared fields stay in flops. The rest of each entry is in the arrays further down.
  line_addr_t [MSHRS-1:0]              line_q;         // holds the set as well
  logic       [MSHRS-1:0][WAY_W-1:0]   way_q;

  // Beat order of each target, needed in the cycle the response beat is chosen
  logic       [MSHRS-1:0][MSHR_TARGETS-1:0] first_beat_q;
  logic       [MSHRS-1:0][MSHR_TARGETS-1:0] both_beats_q;

  // COMMIT DECODE
  logic             commit_alloc;
  logic             commit_rd_merge;
  logic             commit_wr_merge;
  logic             commit_install;
  logic             commit_write;
  logic [OwedW-1:0] commit_beats;
  logic             commit_first_beat;
  target_t          commit_target;
  place_t           commit_place;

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

  assign commit_beats      = OwedW'(commit_i.beat_mask[0]) + OwedW'(commit_i.beat_mask[1]);
  assign commit_first_beat = commit_i.beat_mask[commit_i.crit_beat] ? commit_i.crit_beat :
                                                                     !commit_i.crit_beat;
  assign commit_target = '{
    port: commit_i.port,
    slot: commit_i.rb_slot,
    excl: commit_i.excl
  };
  assign commit_place = '{
    line: commit_i.line,
    set:  commit_i.set,
    way:  commit_i.way,
    part: commit_i.part
  };

  // CAM
  logic [MSHRS-1:0] line_match;
  logic [MSHRS-1:0] has_reads;
  logic [MSHRS-1:0] targets_full;

  always_comb begin
    cam_o = '0;
    for (int unsigned entry = 0; entry < MSHRS; entry++) begin
      has_reads[entry]    = count_q[entry] != '0;
      targets_full[entry] = count_q[entry] == CountW'(MSHR_TARGETS);
      line_match[entry]   = open_q[entry] && line_q[entry] == lookup_line_i;
      cam_o.index         = cam_o.index | (MSHR_W'(entry) & {MSHR_W{line_match[entry]}});
      if (open_q[entry] && !noalloc_q[entry] &&
          set_of(line_q[entry], SLICE_BITS) == lookup_set_i) begin
        cam_o.fill_pending[way_q[entry]] = 1'b1;
      end
    end
    cam_o.hit          = |line_match;
    cam_o.has_reads    = |(line_match & has_reads);
    cam_o.targets_full = |(line_match & targets_full);
    cam_o.noalloc      = |(line_match & noalloc_q);
  end

  // LINE BUFFER PORT ARBITRATION
  // Fills are always accepted, so they take the read port first; merges and install reads come
  // from the in-order data queue and go ahead of target responses.
  logic                rsp_request_valid;
  logic [MSHRS-1:0]    rsp_requests;
  logic [MSHRS-1:0]    rsp_grant;
  logic [MSHR_W-1:0]   rsp_entry;
  logic [TargetW-1:0]  rsp_index;
  logic                rsp_room;
  logic                fill_go;
  logic                merge_go;
  logic                inst_go;
  logic                rsp_go;
  logic                rsp_first_beat;
  logic                rsp_beat;
  logic                rsp_last;
  target_t             rsp_target;      // in the cycle after rsp_go

  assign merge_ready_o   = !fill_valid_i;
  assign inst_rd_ready_o = !fill_valid_i && !merge_valid_i;

  assign fill_go  = fill_valid_i;
  assign merge_go = merge_valid_i && merge_ready_o;
  assign inst_go  = inst_rd_valid_i && inst_rd_ready_o;
  assign rsp_go   = rsp_request_valid && rsp_room && !fill_valid_i && !merge_valid_i &&
                    !inst_rd_valid_i;

  always_comb begin
    for (int unsigned entry = 0; entry < MSHRS; entry++) begin
      rsp_requests[entry] = valid_q[entry] && (&filled_q[entry]) && owed_q[entry] == '0 &&
                            served_q[entry] != count_q[entry];
    end
  end

  slc_rr_arb #(
    .N(MSHRS)
  ) u_rsp_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (rsp_requests),
    .advance_i  (rsp_go),
    .gnt_o      (rsp_grant),
    .gnt_idx_o  (rsp_entry),
    .gnt_valid_o(rsp_request_valid)
  );

  // Critical beat first, then the other beat if the target asked for it
  assign rsp_index      = served_q[rsp_entry][TargetW-1:0];
  assign rsp_first_beat = first_beat_q[rsp_entry][rsp_index];
  assign rsp_beat       = second_q[rsp_entry] ? !rsp_first_beat : rsp_first_beat;
  assign rsp_last       = second_q[rsp_entry] || !both_beats_q[rsp_entry][rsp_index];

  // TARGET ARRAY
  // The port and slot of a target are needed only when the beat leaves the buffer access stage,
  // so they are read with the beat and reach the buffer a cycle later.
  logic               target_write;
  logic [TargetW-1:0] target_write_index;

  assign target_write       = (commit_alloc && !commit_write) || commit_rd_merge;
  assign target_write_index = commit_alloc ? '0 : count_q[commit_i.mshr][TargetW-1:0];

  slc_ram_1r1w #(
    .WIDTH($bits(target_t)),
    .DEPTH(MSHRS * MSHR_TARGETS),
    .MACRO(1'b1)
  ) u_targets (
    .clk_i  (clk_i),
    .we_i   (target_write),
    .waddr_i({commit_i.mshr, target_write_index}),
    .wdata_i(commit_target),
    .re_i   (rsp_go),
    .raddr_i({rsp_entry, rsp_index}),
    .rdata_o(rsp_target)
  );

  // INSTALL SELECTION
  // The selected entry is held in a register until the tag pipeline takes it, so the request
  // stays stable while the set interlock holds it at T0.
  logic [MSHRS-1:0]  install_requests;
  logic [MSHRS-1:0]  install_grant;
  logic              install_select_valid;
  logic [MSHR_W-1:0] install_select;
  logic              select_valid_q;
  logic [MSHR_W-1:0] select_index_q;
  logic              select_load;
  logic              install_fire;
  place_t            install_place;

  // Merges still owed do not hold the install back. The data array performs them ahead of the
  // install reads because its op queue is in commit order, and waiting for them would let a
  // stream of write merges starve the install.
  always_comb begin
    for (int unsigned entry = 0; entry < MSHRS; entry++) begin
      install_requests[entry] = valid_q[entry] && !noalloc_q[entry] && (&filled_q[entry]) &&
                                !sent_q[entry] &&
                                !(select_valid_q && select_index_q == MSHR_W'(entry));
    end
  end

  slc_rr_arb #(
    .N(MSHRS)
  ) u_install_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (install_requests),
    .advance_i  (select_load && install_select_valid),
    .gnt_o      (install_grant),
    .gnt_idx_o  (install_select),
    .gnt_valid_o(install_select_valid)
  );

  assign install_valid_o = select_valid_q;
  assign install_fire    = install_valid_o && install_ready_i;
  assign select_load     = !select_valid_q || install_fire;

  // The place of the selected entry is read again every cycle, so the word stays valid while
  // the request waits.
  slc_ram_1r1w #(
    .WIDTH($bits(place_t)),
    .DEPTH(MSHRS),
    .MACRO(1'b1)
  ) u_install_place (
    .clk_i  (clk_i),
    .we_i   (commit_alloc),
    .waddr_i(commit_i.mshr),
    .wdata_i(commit_place),
    .re_i   (1'b1),
    .raddr_i(select_load ? install_select : select_index_q),
    .rdata_o(install_place)
  );

  always_comb begin
    install_o.mshr  = select_index_q;
    install_o.line  = install_place.line;
    install_o.set   = install_place.set;
    install_o.way   = install_place.way;
    install_o.part  = install_place.part;
    // A write merge committed in this cycle is not yet in the dirty flag. Withdrawing the
    // request instead would lose the one cycle in which a stream of merges leaves T0 free.
    install_o.dirty = dirty_q[select_index_q] || (commit_write && commit_i.mshr == select_index_q);
    install_o.error = error_q[select_index_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
      select_index_q <= '0;
    end else if (select_load) begin
      select_valid_q <= install_select_valid;
      select_index_q <= install_select;
    end
  end

  // RETIREMENT
  // Only merges, installs and parks hold the retirement of the entry they name. Maintenance
  // commits carry a zero entry field, and a walker burst would otherwise hold entry 0 for a pass.
  logic [MSHRS-1:0] ready;
  logic [MSHRS-1:0] release_q;
  logic [MSHRS-1:0] retire;
  logic             commit_names_entry;

  assign commit_names_entry = commit_rd_merge || commit_wr_merge || commit_install ||
                              (commit_i.valid && commit_i.outcome == OUT_PARK);

  always_comb begin
    for (int unsigned entry = 0; entry < MSHRS; entry++) begin
      ready[entry] = valid_q[entry] && (&filled_q[entry]) && owed_q[entry] == '0 &&
                     served_q[entry] == count_q[entry] &&
                     (noalloc_q[entry] ||
                      (installed_q[entry] && (dropped_q[entry] || (&inst_read_q[entry])))) &&
                     !(commit_names_entry && commit_i.mshr == MSHR_W'(entry)) &&
                     !release_q[entry];
    end
  end

  // The release goes out from a register, a cycle after the entry is ready, to keep the commit
  // record off the path into the replay wake. A read merge that the tag pipeline decided before
  // seeing the release can still commit into a no-allocate entry in that cycle. The entry then
  // stays valid but closed, serves the target and is released again later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= ready;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < MSHRS; entry++) begin
      retire[entry] = release_q[entry] && !(commit_rd_merge && commit_i.mshr == MSHR_W'(entry));
    end
  end

  assign freed_o = release_q;

  // FREE ENTRY
  // The two lowest free entries of the next cycle are kept in registers. The entry that
  // commit_i allocates is already taken, because commit_i trails the T4 decision by a cycle and
  // the next decision reads the free index now, so the second one stands in for it.
  logic [MSHRS-1:0]  valid_next;
  logic [MSHRS-1:0]  free_next;
  logic [MSHRS-1:0]  free_rest;
  logic              first_valid_q;
  logic [MSHR_W-1:0] first_index_q;
  logic              second_valid_q;
  logic [MSHR_W-1:0] second_index_q;
  logic              first_taken;

  function automatic logic [MSHR_W-1:0] lowest(logic [MSHRS-1:0] vector);
    lowest = '0;
    for (int entry = MSHRS - 1; entry >= 0; entry--) begin
      if (vector[entry]) lowest = MSHR_W'(entry);
    end
  endfunction

  always_comb begin
    for (int unsigned entry = 0; entry < MSHRS; entry++) begin
      valid_next[entry] = (commit_alloc && commit_i.mshr == MSHR_W'(entry)) ||
                          (valid_q[entry] && !retire[entry]);
    end
    free_next = ~valid_next;
    free_rest = free_next & (free_next - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q  <= 1'b1;
      first_index_q  <= MSHR_W'(0);
      second_valid_q <= 1'b1;
      second_index_q <= MSHR_W'(1);
    end else begin
      first_valid_q  <= |free_next;
      first_index_q  <= lowest(free_next);
      second_valid_q <= |free_rest;
      second_index_q <= lowest(free_rest);
    end
  end

  assign first_taken  = commit_alloc && commit_i.mshr == first_index_q;
  assign free_valid_o = first_taken ? second_valid_q : first_valid_q;
  assign free_index_o = first_taken ? second_index_q : first_index_q;

  // FLUSH MARKS
  // An allocation committed in the mark cycle is a candidate too, because its tag is already in
  // the set as fill-pending and the sweep would pass it by.
  logic [MSHRS-1:0] mark_candidates;

  always_comb begin
    for (int unsigned entry = 0; entry < MSHRS; entry++) begin
      mark_candidates[entry] =
          (open_q[entry] && !noalloc_q[entry] &&
           !(commit_install && commit_i.mshr == MSHR_W'(entry))) ||
          (commit_alloc && commit_i.mshr == MSHR_W'(entry) &&
           commit_i.outcome != OUT_RD_MISS_NOALLOC);
    end
  end

  slc_mshr_mark u_mark (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flush_mark_i   (flush_mark_i),
    .flush_sel_i    (flush_sel_i),
    .candidates_i   (mark_candidates),
    .alloc_i        (commit_alloc),
    .alloc_index_i  (commit_i.mshr),
    .alloc_line_i   (commit_i.line),
    .alloc_way_i    (commit_i.way),
    .alloc_part_i   (commit_i.part),
    .sent_i         (install_fire),
    .sent_index_i   (select_index_q),
    .install_i      (commit_install),
    .install_index_i(commit_i.mshr),
    .retire_i       (retire),
    .marked_o       (mshr_marked_o)
  );

  // ENTRY UPDATE
  for (genvar entry = 0; entry < MSHRS; entry++) begin : gen_entry
    logic             mine;
    logic             alloc;
    logic             fill_here;
    logic             merge_here;
    logic             inst_here;
    logic             rsp_here;
    logic [OwedW-1:0] owed_add;
    logic [BEATS-1:0] fill_onehot;

    assign mine        = commit_i.mshr == MSHR_W'(entry);
    assign alloc       = commit_alloc && mine;
    assign fill_here   = fill_go && fill_i.mshr == MSHR_W'(entry);
    assign merge_here  = merge_go && merge_mshr_i == MSHR_W'(entry);
    assign inst_here   = inst_go && inst_rd_mshr_i == MSHR_W'(entry);
    assign rsp_here    = rsp_go && rsp_grant[entry];
    assign owed_add    = (commit_write && mine) ? commit_beats : '0;
    assign fill_onehot = BEATS'(1) << fill_i.beat;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[entry]      <= 1'b0;
        open_q[entry]       <= 1'b0;
        noalloc_q[entry]    <= 1'b0;
        dirty_q[entry]      <= 1'b0;
        error_q[entry]      <= 1'b0;
        error_resp_q[entry] <= RESP_OKAY;
        filled_q[entry]     <= '0;
        touched_q[entry]    <= '0;
        owed_q[entry]       <= '0;
        count_q[entry]      <= '0;
        served_q[entry]     <= '0;
        second_q[entry]     <= 1'b0;
        sent_q[entry]       <= 1'b0;
        installed_q[entry]  <= 1'b0;
        dropped_q[entry]    <= 1'b0;
        inst_read_q[entry]  <= '0;
      end else begin
        // Allocation
        if (alloc) begin
          valid_q[entry]      <= 1'b1;
          open_q[entry]       <= 1'b1;
          noalloc_q[entry]    <= commit_i.outcome == OUT_RD_MISS_NOALLOC;
          dirty_q[entry]      <= commit_write;
          error_q[entry]      <= 1'b0;
          error_resp_q[entry] <= RESP_OKAY;
          filled_q[entry]     <= '0;
          touched_q[entry]    <= '0;
          count_q[entry]      <= CountW'(!commit_write);
          served_q[entry]     <= '0;
          second_q[entry]     <= 1'b0;
          sent_q[entry]       <= 1'b0;
          installed_q[entry]  <= 1'b0;
          dropped_q[entry]    <= 1'b0;
          inst_read_q[entry]  <= '0;
        end else if (release_q[entry]) begin
          valid_q[entry] <= !retire[entry];
          open_q[entry]  <= 1'b0;
        end

        // Secondary misses and install commit
        if (commit_rd_merge && mine) begin
          count_q[entry] <= count_q[entry] + 1'b1;
        end
        if (commit_wr_merge && mine) begin
          dirty_q[entry] <= 1'b1;
        end
        if (commit_install && mine) begin
          open_q[entry]      <= 1'b0;
          installed_q[entry] <= 1'b1;
          dropped_q[entry]   <= commit_i.outcome == OUT_INSTALL_DROP;
        end

        // Merge beats owed
        owed_q[entry] <= owed_q[entry] + owed_add - OwedW'(merge_here);

        // Fill beats
        if (fill_here) begin
          filled_q[entry] <= filled_q[entry] | fill_onehot;
          if (fill_i.resp[1] && !error_q[entry]) begin
            error_q[entry]      <= 1'b1;
            error_resp_q[entry] <= fill_i.resp;
          end
        end

        // Line buffer beats holding data of this allocation
        if (fill_here) touched_q[entry][fill_i.beat] <= 1'b1;
        if (merge_here) touched_q[entry][merge_beat_i] <= 1'b1;

        // Target responses
        if (rsp_here) begin
          if (rsp_last) begin
            served_q[entry] <= served_q[entry] + 1'b1;
            second_q[entry] <= 1'b0;
          end else begin
            second_q[entry] <= 1'b1;
          end
        end

        // Install path
        if (install_fire && select_index_q == MSHR_W'(entry)) begin
          sent_q[entry] <= 1'b1;
        end
        if (inst_here) begin
          inst_read_q[entry][inst_rd_beat_i] <= 1'b1;
        end
      end
    end

    // Compared fields and beat order
    always_ff @(posedge clk_i) begin
      if (alloc) begin
        line_q[entry] <= commit_i.line;
        way_q[entry]  <= commit_i.way;
      end
      if (target_write && mine) begin
        first_beat_q[entry][target_write_index] <= commit_first_beat;
        both_beats_q[entry][target_write_index] <= &commit_i.beat_mask;
      end
    end
  end

  // FILL REQUESTS
  // Requests leave in allocation order from a queue in an array. The head is read every cycle;
  // a push into the word being read is taken from a register, because that read returns the
  // old word.
  logic [FillPtrW-1:0] fill_head_q;
  logic [FillPtrW-1:0] fill_tail_q;
  logic [FillPtrW-1:0] fill_head_next;
  logic                fill_pop;
  fill_req_t           fill_push;
  fill_req_t           fill_read;
  fill_req_t           fill_bypass_q;
  logic                fill_bypass_valid_q;

  assign fill_push = '{
    line:      commit_i.line,
    crit_beat: commit_write ? 1'b0 : commit_i.crit_beat,
    mshr:      commit_i.mshr
  };

  assign fill_req_valid_o = fill_head_q != fill_tail_q;
  assign fill_pop         = fill_req_valid_o && fill_req_ready_i;
  assign fill_head_next   = fill_head_q + FillPtrW'(fill_pop);

  slc_ram_1r1w #(
    .WIDTH($bits(fill_req_t)),
    .DEPTH(FillDepth),
    .MACRO(1'b1)
  ) u_fill_queue (
    .clk_i  (clk_i),
    .we_i   (commit_alloc),
    .waddr_i(fill_tail_q),
    .wdata_i(fill_push),
    .re_i   (1'b1),
    .raddr_i(fill_head_next),
    .rdata_o(fill_read)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_head_q         <= '0;
      fill_tail_q         <= '0;
      fill_bypass_valid_q <= 1'b0;
    end else begin
      fill_head_q         <= fill_head_next;
      fill_tail_q         <= fill_tail_q + FillPtrW'(commit_alloc);
      fill_bypass_valid_q <= commit_alloc && fill_tail_q == fill_head_next;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_bypass_q <= fill_push;
  end

  assign fill_req_o = fill_bypass_valid_q ? fill_bypass_q : fill_read;

  // FILL ERROR EVENT
  // The place of the filling entry is read with every fill beat and used in the next cycle.
  logic   fill_complete;
  logic   fill_failed;
  logic   err_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  place_t fill_place;     // the partition is not reported
  // verilator lint_on UNUSEDSIGNAL

  assign fill_complete = &(filled_q[fill_i.mshr] | (BEATS'(1) << fill_i.beat));
  assign fill_failed   = error_q[fill_i.mshr] || fill_i.resp[1];

  slc_ram_1r1w #(
    .WIDTH($bits(place_t)),
    .DEPTH(MSHRS),
    .MACRO(1'b1)
  ) u_fill_place (
    .clk_i  (clk_i),
    .we_i   (commit_alloc),
    .waddr_i(commit_i.mshr),
    .wdata_i(commit_place),
    .re_i   (fill_valid_i),
    .raddr_i(fill_i.mshr),
    .rdata_o(fill_place)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= fill_valid_i && fill_complete && fill_failed;
    end
  end

  always_comb begin
    err_evt_o = '0;
    if (err_valid_q) begin
      err_evt_o.valid = 1'b1;
      err_evt_o.kind  = ERR_FILL;
      err_evt_o.set   = fill_place.set;
      err_evt_o.way   = fill_place.way;
      err_evt_o.line  = fill_place.line;
    end
  end

  // LINE BUFFER ACCESS
  logic [MSHR_W-1:0]         access_entry;
  logic                      access_beat;
  logic [BEAT_W-1:0]         access_data;
  logic [WORDS_PER_BEAT-1:0] access_poison;

  always_comb begin
    access_entry  = rsp_entry;
    access_beat   = rsp_beat;
    access_data   = fill_i.data;
    access_poison = fill_i.poison;
    if (fill_go) begin
      access_entry = fill_i.mshr;
      access_beat  = fill_i.beat;
    end else if (merge_go) begin
      access_entry  = merge_mshr_i;
      access_beat   = merge_beat_i;
      access_data   = merge_i.data;
      access_poison = merge_i.poison;
    end else if (inst_go) begin
      access_entry = inst_rd_mshr_i;
      access_beat  = inst_rd_beat_i;
    end
  end

  slc_mshr_buf u_buf (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .valid_i         (fill_go || merge_go || inst_go || rsp_go),
    .fill_i          (fill_go),
    .merge_i         (merge_go),
    .install_i       (inst_go),
    .addr_i          ({access_entry, access_beat}),
    .touched_i       (touched_q[access_entry][access_beat]),
    .error_i         (error_q[access_entry]),
    .error_resp_i    (error_resp_q[access_entry]),
    .last_i          (rsp_last),
    .data_i          (access_data),
    .strb_i          (merge_i.strb),
    .poison_i        (access_poison),
    .port_i          (rsp_target.port),
    .slot_i          (rsp_target.slot),
    .excl_i          (rsp_target.excl),
    .rsp_room_o      (rsp_room),
    .rsp_valid_o     (rsp_valid_o),
    .rsp_ready_i     (rsp_ready_i),
    .rsp_o           (rsp_o),
    .inst_valid_o    (inst_rd_data_valid_o),
    .inst_o          (inst_rd_data_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic open_line_shared();
    for (int unsigned first = 0; first < MSHRS; first++) begin
      for (int unsigned second = first + 1; second < MSHRS; second++) begin
        if (valid_q[first] && open_q[first] && valid_q[second] && open_q[second] &&
            line_q[first] == line_q[second]) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  logic [MSHRS-1:0] owed_any;
  logic             rsp_held;
  logic             port_taken;

  always_comb begin
    for (int unsigned entry = 0; entry < MSHRS; entry++) begin
      owed_any[entry] = owed_q[entry] != '0;
    end
  end

  assign rsp_held   = rsp_valid_o && !rsp_ready_i;
  assign port_taken = fill_valid_i || merge_valid_i || inst_rd_valid_i;

  `SLC_ASSERT(open_lines_unique_a, !open_line_shared())
  `SLC_ASSERT(alloc_free_entry_a, commit_alloc |-> !valid_q[commit_i.mshr])
  `SLC_ASSERT(marked_valid_a, (mshr_marked_o & ~valid_q) == '0)
  `SLC_ASSERT(alloc_unique_line_a, commit_alloc |-> !cam_line_open(commit_i.line))
  `SLC_ASSERT(rd_merge_open_a,
              commit_rd_merge |-> valid_q[commit_i.mshr] && open_q[commit_i.mshr] &&
                                  count_q[commit_i.mshr] < CountW'(MSHR_TARGETS))
  `SLC_ASSERT(wr_merge_no_reads_a,
              commit_wr_merge |-> valid_q[commit_i.mshr] && open_q[commit_i.mshr] &&
                                  count_q[commit_i.mshr] == '0 && !sent_q[commit_i.mshr])
  `SLC_ASSERT(install_commit_sent_a,
              commit_install |-> valid_q[commit_i.mshr] && sent_q[commit_i.mshr] &&
                                 !installed_q[commit_i.mshr])
  `SLC_ASSERT(merge_owed_a, merge_go |-> owed_q[merge_mshr_i] != '0)
  `SLC_ASSERT(owed_no_overflow_a,
              commit_write |-> owed_q[commit_i.mshr] <= OwedW'((1 << OwedW) - 1 - BEATS))
  `SLC_ASSERT(fill_expected_a,
              fill_valid_i |-> valid_q[fill_i.mshr] && !filled_q[fill_i.mshr][fill_i.beat])
  `SLC_ASSERT(inst_read_expected_a,
              inst_go |-> valid_q[inst_rd_mshr_i] && installed_q[inst_rd_mshr_i] &&
                          !dropped_q[inst_rd_mshr_i] &&
                          !inst_read_q[inst_rd_mshr_i][inst_rd_beat_i])
  `SLC_ASSERT(fill_count_a,
              32'(FillPtrW'(fill_tail_q - fill_head_q)) <= $countones(valid_q))
  `SLC_ASSERT(open_valid_a, (open_q & ~valid_q) == '0)
  `SLC_ASSERT(alloc_set_a, commit_alloc |-> commit_i.set == set_of(commit_i.line, SLICE_BITS))
  `SLC_ASSERT(free_index_a,
              free_valid_o |-> !valid_q[free_index_o] &&
                               !(commit_alloc && commit_i.mshr == free_index_o))
  `SLC_ASSERT(install_grant_a, (install_grant & ~install_requests) == '0)
  `SLC_ASSERT(install_stable_a,
              install_valid_o && !install_ready_i |=> select_valid_q &&
                                                       $stable(select_index_q))
  `SLC_ASSERT(target_port_a, commit_rd_merge |-> 32'(commit_i.port) < NUM_PORTS)
  `SLC_ASSERT(release_merge_a,
              commit_names_entry && release_q[commit_i.mshr] |->
                  (commit_rd_merge && noalloc_q[commit_i.mshr]) || commit_i.outcome == OUT_PARK)

  function automatic logic cam_line_open(line_addr_t line);
    for (int unsigned entry = 0; entry < MSHRS; entry++) begin
      if (valid_q[entry] && open_q[entry] && line_q[entry] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Retirement bound. Cycles are counted from the last fill beat, leaving out those in which the
  // entry waits on the outside: merge data owed, the response output held, the line buffer port
  // taken by a fill, merge or install read, the selected install request held, and the install
  // op in the tag pipeline or awaiting its reads by the data array.
  for (genvar entry = 0; entry < MSHRS; entry++) begin : gen_bound
    logic [15:0] age_q;
    logic        waiting;

    assign waiting = owed_any[entry] || rsp_held || port_taken ||
                     (select_valid_q && !install_fire) ||
                     (sent_q[entry] && !installed_q[entry]) ||
                     (installed_q[entry] && !dropped_q[entry] && !(&inst_read_q[entry]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q <= '0;
      end else if (!valid_q[entry] || !(&filled_q[entry])) begin
        age_q <= '0;
      end else if (!waiting && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end

    `SLC_ASSERT(retire_bound_a, age_q <= 16'(RetireBound))
  end
`endif

endmodule
