// Slice tag pipeline: stage records, port schedule, epoch view and commit control, around the
// issue, hazard, set store, lookup, decision, replay, commit record, set write and field units.
module slc_tagpipe
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
#(
  parameter int unsigned NUM_PORTS   = 4,
  parameter int unsigned SLICE_BITS  = 3,
  parameter bit          HAS_STAMP   = 1'b1
) (
  input  logic                clk_i,
  input  logic                rst_ni,         // slice reset, before this unit's own leaf
  input  logic [SLICE_W-1:0]  slice_index_i,

  // Issue sources, each with a one-entry landing
  input  logic                req_valid_i,
  output logic                req_ready_o,
  input  req_t                req_i,
  input  req_fields_t         req_fields_i,   // stored at issue, read back at commit
  input  logic                install_valid_i,
  output logic                install_ready_o,
  input  install_req_t        install_i,
  input  logic                rcw_valid_i,
  output logic                rcw_ready_o,
  input  rcw_req_t            rcw_i,
  input  logic                maint_valid_i,
  output logic                maint_ready_o,
  input  maint_op_t           maint_i,
  input  logic                maint_keeper_i,  // flush step the kept write-back entry is for
  input  logic                flush_wait_i,    // a flush step waits for a write-back release
  output logic                grant_flush_o,   // a release is kept for that flush step
  // The start pulse is slc_maint's business, the selector is held for the whole flush.
  /* verilator lint_off UNUSEDSIGNAL */
  input  flush_cmd_t          flush_sel_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                pass_start_o,

  // Hazard lookup for the op in T2
  output line_addr_t          lookup_line_o,
  output logic [SET_W-1:0]    lookup_set_o,
  output logic                lookup_valid_o,
  input  mshr_cam_t           mshr_cam_i,
  input  wb_cam_t             wb_cam_i,

  // Releases of MSHRs and write-back entries
  input  logic [MSHRS-1:0]    mshr_freed_i,
  input  logic [WBS-1:0]      wb_freed_i,

  // Commit
  output commit_t             commit_o,
  output logic                ack_valid_o,
  output wr_ack_t             ack_o,
  // Epoch lengths concern only the generators in slc_part.
  /* verilator lint_off UNUSEDSIGNAL */
  input  part_tables_t        tables_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output occ_evt_t            occ_evt_o,
  output err_evt_t            err_evt_o,
  input  logic                data_ready_i,
  input  logic                init_done_i,

  // First beat of a read hit, to the data unit's bank groups
  output data_launch_t        launch_o,
  output logic                read_ahead_o    // a read was at T0, T1 or T2 in the last cycle
);

  `include "slc_assert.svh"

  // RESET LEAF
  logic rst_n;

  slc_rst_stage u_rst_stage (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // STAGE REGISTERS
  logic            tag_read_q;    // the op in T1 reads in this cycle
  logic            tag_reread_q;  // the op held in T2 reads again

  logic            t1_valid_q;
  pipe_op_t        t1_op_q;

  logic            t2_valid_q;
  pipe_op_t        t2_op_q;
  logic            t2_word_q;   // RAM outputs carry the words of the op in T2

  logic            t3_valid_q;
  pipe_op_t        t3_op_q;
  hazard_t         t3_hazard;
  logic            t3_fix;        // the set spends this cycle on a correction

  logic            t4_valid_q;
  pipe_op_t        t4_op_q;
  hazard_t         t4_hazard;
  tag_word_set_t   t4_words;
  lookup_t         t4_lookup;     // lookup record of the op in T4, held by the lookup unit
  tag_err_t        t4_err;
  logic [WAYS-1:0] t4_bad;        // ways the op in T4 corrected
  logic            t4_first_q;    // first cycle of the op in T4
  logic            t4_crit_beat_q;
  logic            t3_crit_beat;
  logic            t3_hit;        // the op in T3 hits
  req_fields_t     t4_fields;     // request fields of the op in T4

  logic [PARTS-1:0][EPOCH_W-1:0] e_cur_q;   // epochs latched at the start of this pass
  logic [PARTS-1:0][EPOCH_W-1:0] e_prev_q;
  logic [SET_W:0]  walk_ptr_q;              // sets walked in this pass
  logic            pass_start_q;

  // Sets of the ops in T1-T4
  logic [SET_W-1:0] t1_set;
  logic [SET_W-1:0] t2_set;
  logic [SET_W-1:0] t3_set;
  logic [SET_W-1:0] t4_set;

  assign t1_set = op_set(t1_op_q, SLICE_BITS);
  assign t2_set = op_set(t2_op_q, SLICE_BITS);
  assign t3_set = op_set(t3_op_q, SLICE_BITS);
  assign t4_set = op_set(t4_op_q, SLICE_BITS);

  // PIPE FLOW
  logic t1_move;
  logic t1_free;
  logic t2_move;
  logic t2_free;
  logic t3_move;
  logic t3_free;
  logic t4_free;
  logic commit_fire;
  logic t1_reads;
  logic t2_needs_data;
  logic t4_stall;
  decision_t decision;
  logic excl_wait;               // exclusive op in its first T4 cycle, its fields not yet read
  logic t2_stale_q;              // the op in T2 read its set before this cycle's set write
  logic excl_live;
  logic walk_write;              // the walk step in T4 writes its set when it commits
  logic walk_yield_arm;          // it would let a waiting new request read first
  logic req_waiting;             // a new request could take T1
  logic commit_go;               // data unit ready and no walk step yielding

  // Every move is split into the part known from the stage flops and the part that waits
  // for commit_go, so the late ready and request valid pass one AND-OR before the T3 and T4
  // set loads.
  logic t4_commit_ok;    // T4 commits with commit_go
  logic t3_can;
  logic t3_move_now;
  logic t3_move_ready;   // moves if T4 commits
  logic t2_can;
  logic t2_move_now;
  logic t2_move_ready;

  assign commit_go    = data_ready_i && !(walk_yield_arm && req_waiting);
  assign t4_commit_ok = t4_valid_q && !t4_stall;
  assign commit_fire  = t4_commit_ok && commit_go;
  assign t4_free      = !t4_valid_q || commit_fire;

  assign t3_can        = t3_valid_q && !t3_fix;
  assign t3_move_now   = t3_can && !t4_valid_q;
  assign t3_move_ready = t3_can && t4_commit_ok;
  assign t3_move       = t3_move_now || (t3_move_ready && commit_go);
  assign t3_free       = !t3_valid_q || t3_move;

  assign t2_needs_data = op_reads_tags(t2_op_q.op);
  assign t2_can        = t2_valid_q && (!t2_needs_data || t2_word_q);
  assign t2_move_now   = t2_can && (!t3_valid_q || t3_move_now);
  assign t2_move_ready = t2_can && t3_move_ready;
  assign t2_move       = t2_move_now || (t2_move_ready && commit_go);
  assign t2_free       = !t2_valid_q || t2_move;

  assign t1_reads = op_reads_tags(t1_op_q.op);
  assign t1_move  = t1_valid_q && t2_free && (!t1_reads || tag_read_q);
  assign t1_free  = !t1_valid_q || t1_move;

  // WALK STEP YIELD
  // A walk step that writes its set commits a cycle late when a new request waits at T0 and
  // T1 can take it with T3 and T4 held, and no op stays in T2 to read its set again, so that
  // the request's T1 read comes before the set write. The step yields in its first T4 cycle
  // only, because the request may be held.
  logic t1_free_alone;

  assign t1_free_alone  = t1_valid_q ? ((!t1_reads || tag_read_q) && !t2_valid_q) :
                                       (!t2_valid_q || !t3_valid_q);
  assign walk_yield_arm = walk_write && t4_first_q && t1_free_alone;

  // LANDINGS AND T0 ISSUE
  logic                replay_valid;
  logic [REPLAY_W-1:0] replay_entry;
  line_addr_t          replay_line;
  replay_payload_t     replay_payload;
  logic [SET_W-1:0]    replay_set;
  logic [REPLAY_W:0]   replay_count;
  pipe_op_t            issue_op;
  logic                issue_valid;
  logic                issue_replay;
  logic                req_take;      // a new request issues
  logic                req_read_take;
  req_fields_t         req_fields;
  logic [SLOT_W-1:0]   read_slot;

  slc_tagpipe_issue #(
    .NUM_PORTS  (NUM_PORTS),
    .SLICE_BITS (SLICE_BITS)
  ) u_issue (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .req_valid_i     (req_valid_i),
    .req_ready_o     (req_ready_o),
    .req_i           (req_i),
    .req_fields_i    (req_fields_i),
    .install_valid_i (install_valid_i),
    .install_ready_o (install_ready_o),
    .install_i       (install_i),
    .rcw_valid_i     (rcw_valid_i),
    .rcw_ready_o     (rcw_ready_o),
    .rcw_i           (rcw_i),
    .maint_valid_i   (maint_valid_i),
    .maint_ready_o   (maint_ready_o),
    .maint_i         (maint_i),
    .maint_keeper_i  (maint_keeper_i),
    .init_done_i     (init_done_i),
    .stage_valid_i   ({t4_valid_q, t3_valid_q, t2_valid_q, t1_valid_q}),
    .stage_set_i     ({t4_set, t3_set, t2_set, t1_set}),
    .stage_op_i      ({t4_op_q.op, t3_op_q.op, t2_op_q.op, t1_op_q.op}),
    .stage_replay_i  ({t4_op_q.replay, t3_op_q.replay, t2_op_q.replay, t1_op_q.replay}),
    .walk_write_i    (walk_write),
    .replay_valid_i  (replay_valid),
    .replay_entry_i  (replay_entry),
    .replay_line_i   (replay_line),
    .replay_set_i    (replay_set),
    .replay_count_i  (replay_count),
    .read_slot_i     (read_slot),
    .merge_i         (commit_fire && (decision.outcome == OUT_WR_MERGE)),
    .merge_mshr_i    (decision.mshr),
    .free_i          (t1_free),
    .req_waiting_o   (req_waiting),
    .issue_valid_o   (issue_valid),
    .issue_op_o      (issue_op),
    .issue_replay_o  (issue_replay),
    .store_o         (req_take),
    .store_read_o    (req_read_take),
    .store_fields_o  (req_fields)
  );

  // A replay reads the rest of its request from the replay array at issue, and the word is
  // merged into the op in its first T1 cycle. The read/write choice waits for it as well.
  logic     t1_fill_q;
  pipe_op_t t1_op;

  always_comb begin
    t1_op = t1_op_q;
    if (t1_fill_q) begin
      t1_op.op  = replay_payload.write ? OP_WRITE : OP_READ;
      t1_op.req = request_of(t1_op_q.req.line, replay_payload);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
      t1_fill_q  <= 1'b0;
    end else begin
      if (t1_free) t1_valid_q <= issue_valid;
      t1_fill_q <= t1_free && issue_replay;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_free && issue_valid) begin
      t1_op_q <= issue_op;
    end else if (t1_fill_q) begin
      t1_op_q <= t1_op;
    end
  end

  // T1 TAG AND PLRU READ
  logic                tag_reread_next;
  logic                set_write;
  logic                t1_valid_next;
  logic                t1_reads_next;
  logic [SET_W-1:0]    t1_set_next;
  logic                tag_read_next;
  logic [SET_W-1:0]    tag_addr;      // address of this cycle's access
  tag_word_set_t       tag_wdata;
  logic                plru_we;
  logic [SET_W-1:0]    plru_waddr;
  logic [PLRU_W-1:0]   plru_wdata;
  logic [PLRU_W-1:0]   t3_plru;
  tag_set_t            t3_entries;
  logic [REPLAYS-1:0]  replay_match;
  logic [REPLAYS-1:0][REPLAYS-1:0] replay_older;

  // PORT SCHEDULE
  // The address and enable of both arrays come straight from flops in the set store, set up
  // a cycle early, because they load the pins of every tag macro. The port goes to the set write first,
  // then to an op held in T2, which reads its set again in every cycle it stays, and then
  // to the op in T1, which reads whenever the port is free and moves only after a read.
  // An op held in T2 thus costs one idle cycle after it moves, in exchange for no hold
  // flops on the 591 RAM output bits.
  assign t1_valid_next   = t1_free ? issue_valid : t1_valid_q;
  assign t1_reads_next   = (t1_free && issue_valid) ? op_reads_tags(issue_op.op) : t1_reads;
  assign t1_set_next     = (t1_free && issue_valid) ? op_set(issue_op, SLICE_BITS) : t1_set;
  assign tag_reread_next = !set_write && t2_valid_q && !t2_move && t2_needs_data;
  assign tag_read_next   = !set_write && !tag_reread_next && t1_valid_next && t1_reads_next;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tag_read_q   <= 1'b0;
      tag_reread_q <= 1'b0;
    end else begin
      tag_read_q   <= tag_read_next;
      tag_reread_q <= tag_reread_next;
    end
  end

  // SET STORE AND SET WRITE
  logic [WAYS-1:0] t3_known;  // bad ways of the T3 words that a walk step already logged

  slc_tagpipe_store u_store (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .tag_req_i    (set_write || tag_reread_next || tag_read_next),
    .tag_we_i     (set_write),
    .tag_addr_i   (set_write ? t4_set : (tag_reread_next ? t2_set : t1_set_next)),
    .plru_re_i    (tag_reread_next || tag_read_next),
    .plru_raddr_i (tag_reread_next ? t2_set : t1_set_next),
    .tag_addr_o   (tag_addr),
    .tag_wdata_i  (tag_wdata),
    .plru_we_i    (plru_we),
    .plru_waddr_i (plru_waddr),
    .plru_wdata_i (plru_wdata),
    .t2_move_i    (t2_move),
    .t3_reads_i   (t3_valid_q && op_reads_tags(t3_op_q.op)),
    .t3_known_i   (t3_known),
    .t3_fix_o     (t3_fix),
    .t3_entries_o (t3_entries),
    .t3_plru_o    (t3_plru),
    .t3_move_i    (t3_move),
    .t4_words_o   (t4_words),
    .t4_err_o     (t4_err),
    .t4_bad_o     (t4_bad)
  );

  // SET WRITTEN BEHIND A REQUEST
  // A new request can follow a walk step of its set and read the set before the step's set
  // write. It keeps the words it read and takes the step's restamp mask and corrected ways
  // along, held with it until it commits: the lookup tests the restamped ways as dead under
  // the walked view, a hit on one of them refreshes its stamp, and a set write of the request
  // restamps them too. It corrects the bad ways again in T3 but reports only those the step
  // did not correct. The step's record comes from T4 while the request is in T3, from the
  // commit when the request moves out of T2 in that cycle, and from the set write when it
  // moves in the cycle of the write. An op that stays in T2 over the write reads its set
  // again and takes nothing.
  logic             t3_reads;
  logic             walk_commit;     // the walk step in T4 commits with a set write
  logic [WAYS-1:0]  walk_restamp;    // ways it restamps
  logic             t3_walk_write;
  logic             t2_walk_write;   // the op moving out of T2 read the set the step writes
  logic [WAYS-1:0]  write_restamp;   // ways restamped by this cycle's set write
  logic [WAYS-1:0]  write_bad_q;     // ways corrected by the step of this cycle's set write
  logic [WAYS-1:0]  t3_restamp;
  logic [WAYS-1:0]  t3_restamp_q;    // ways of the T3 words restamped after their read
  logic [WAYS-1:0]  t3_known_q;
  logic [WAYS-1:0]  t4_restamp_q;
  logic             t2_next_reads;   // the op in T2 in the next cycle holds a set read
  logic [SET_W-1:0] t2_next_set;

  assign t3_reads      = t3_valid_q && op_reads_tags(t3_op_q.op);
  assign walk_write    = t4_valid_q && (t4_op_q.op == OP_WALK) &&
                         ((HAS_STAMP && (t4_lookup.restamp != '0)) || t4_err.ce || t4_err.ue);
  assign walk_commit   = commit_fire && walk_write;
  assign walk_restamp  = HAS_STAMP ? t4_lookup.restamp : '0;
  assign t3_walk_write = walk_write && t3_reads && (t3_set == t4_set);
  assign t2_walk_write = walk_commit && t2_needs_data && (t2_set == t4_set);
  assign t3_restamp    = t3_restamp_q | (t3_walk_write ? walk_restamp : '0);
  assign t3_known      = t3_known_q | (t3_walk_write ? t4_bad : '0);

  assign t2_next_reads = t1_move ? t1_reads : (t2_valid_q && t2_needs_data && !t2_move);
  assign t2_next_set   = t1_move ? t1_set : t2_set;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      t2_stale_q   <= 1'b0;
      write_bad_q  <= '0;
      t3_restamp_q <= '0;
      t3_known_q   <= '0;
      t4_restamp_q <= '0;
    end else begin
      t2_stale_q  <= walk_commit && t2_next_reads && (t2_next_set == t4_set);
      write_bad_q <= t4_bad;
      if (t2_move) begin
        t3_restamp_q <= (t2_stale_q ? write_restamp : '0) | (t2_walk_write ? walk_restamp : '0);
        t3_known_q   <= (t2_stale_q ? write_bad_q : '0) | (t2_walk_write ? t4_bad : '0);
      end else if (commit_fire && t3_walk_write && !t3_move) begin
        t3_restamp_q <= t3_restamp;
        t3_known_q   <= t3_known;
      end
      if (t3_move) t4_restamp_q <= t3_restamp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid_q <= 1'b0;
      t2_word_q  <= 1'b0;
    end else begin
      if (t2_free) t2_valid_q <= t1_move;
      t2_word_q <= (t1_move && t1_reads) || (tag_reread_q && !t2_move);
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_move) t2_op_q <= t1_op;
  end

  // T2 HAZARD LOOKUP
  // The CAMs answer for the op in T2, and the hazard unit keeps the answer with the later
  // releases until the op commits.
  slc_tagpipe_hazard u_hazard (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .mshr_freed_i (mshr_freed_i),
    .wb_freed_i   (wb_freed_i),
    .mshr_cam_i   (mshr_cam_i),
    .wb_cam_i     (wb_cam_i),
    .parked_i     (replay_match),
    .t2_request_i (op_is_request(t2_op_q.op)),
    .t2_maint_i   (op_is_maint(t2_op_q.op)),
    .t1_move_i    (t1_move),
    .t2_move_i    (t2_move),
    .t3_move_i    (t3_move),
    .t3_o         (t3_hazard),
    .t4_o         (t4_hazard)
  );

  // The CAM valid has its own flop, which follows t1_valid_q for request ops.
  logic lookup_valid_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else if (t1_free) begin
      lookup_valid_q <= issue_valid && op_is_request(issue_op.op);
    end
  end

  assign lookup_valid_o = lookup_valid_q;
  assign lookup_line_o  = t1_op_q.req.line;
  assign lookup_set_o   = t1_set;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      t3_valid_q <= 1'b0;
    end else if (t3_free) begin
      t3_valid_q <= t2_move;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_move) t3_op_q <= t2_op_q;
  end

  // T3 LOOKUP
  // The lookup reads the partition tables for the op in T3 and keeps its record for T4.
  slc_tagpipe_lookup #(
    .SLICE_BITS (SLICE_BITS),
    .HAS_STAMP  (HAS_STAMP)
  ) u_lookup (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .slice_index_i    (slice_index_i),
    .valid_i          (t3_valid_q),
    .op_i             (t3_op_q),
    .hazard_i         (t3_hazard),
    .tables_i         (tables_i),
    .entries_i        (t3_entries),
    .plru_i           (t3_plru),
    .flush_sel_i      (flush_sel_i),
    .replay_older_i   (replay_older),
    .e_cur_i          (e_cur_q),
    .e_prev_i         (e_prev_q),
    .walk_ptr_i       (walk_ptr_q),
    .walked_i         (HAS_STAMP && t4_valid_q && (t4_op_q.op == OP_WALK) && (t4_set == t3_set)),
    .restamped_i      (t3_restamp),
    .move_i           (t3_move),
    .t4_o             (t4_lookup),
    .hit_o            (t3_hit)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      t4_valid_q <= 1'b0;
    end else if (t4_free) begin
      t4_valid_q <= t3_move;
    end
  end

  always_ff @(posedge clk_i) begin
    t4_first_q <= t3_move;
    if (t3_move) begin
      t4_op_q        <= t3_op_q;
      t4_crit_beat_q <= t3_crit_beat;
    end
  end

  // T4 COMMIT
  logic [WAY_W-1:0] focus_way;    // the one way a decision or record reads
  tag_entry_t focus_entry;

  // REPLAY QUEUE, FREE ENTRIES AND KEPT ENTRY
  logic                mshr_free_valid;
  logic [MSHR_W-1:0]   mshr_free_index;
  logic                wb_valid;      // free write-back entry, or the kept one for its owner
  logic [WB_W-1:0]     wb_index;
  logic                mshr_freed_recent;  // a release in the last cycle
  logic                any_freed_recent;

  slc_tagpipe_park #(
    .SLICE_BITS(SLICE_BITS)
  ) u_park (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .mshr_freed_i        (mshr_freed_i),
    .wb_freed_i          (wb_freed_i),
    .mshr_freed_recent_o (mshr_freed_recent),
    .any_freed_recent_o  (any_freed_recent),
    .flush_wait_i        (flush_wait_i),
    .grant_flush_o       (grant_flush_o),
    .fire_i              (commit_fire),
    .t4_valid_i          (t4_valid_q),
    .t4_op_i             (t4_op_q),
    .decision_i          (decision),
    .mshr_free_valid_o   (mshr_free_valid),
    .mshr_free_index_o   (mshr_free_index),
    .wb_free_valid_o     (wb_valid),
    .wb_free_index_o     (wb_index),
    .issue_valid_o       (replay_valid),
    .issue_entry_o       (replay_entry),
    .issue_line_o        (replay_line),
    .issue_set_o         (replay_set),
    .issue_ready_i       (issue_replay),
    .payload_o           (replay_payload),
    .count_o             (replay_count),
    .cam_line_i          (t2_op_q.req.line),
    .cam_replay_i        (t2_op_q.replay),
    .cam_entry_i         (t2_op_q.entry),
    .cam_match_o         (replay_match),
    .older_o             (replay_older)
  );

  // Focus way
  // A walk step reads its scrub way, a flush step its lowest matching way, a request its hit
  // way or on a miss its victim, and every other op its hit way. Wherever the decision or the
  // record reads an entry of the set, it is this one.
  always_comb begin
    unique case (t4_op_q.op)
      OP_WALK:           focus_way = t4_op_q.way;
      OP_FLUSH:          focus_way = t4_lookup.flush_way;
      OP_READ, OP_WRITE: focus_way = t4_lookup.hit ? t4_lookup.hit_way : t4_lookup.victim_way;
      default:           focus_way = t4_lookup.hit_way;
    endcase
  end

  assign focus_entry = t4_words[focus_way].entry;

  // Stale hit
  // The epoch view of the op's set is the one the lookup saw: between T3 and T4 it changes
  // only for the set of a walk step, and the lookup of an op behind that step already takes
  // the walked view. A pass start moves every other set from E_cur to E_prev, which then
  // holds the same epochs. A hit way that a walk step restamped after the read holds the
  // walked view in its old stamp, and is stale all the same.
  logic [EPOCH_W-1:0] hit_view;
  logic               hit_stale;

  assign hit_view  = ({1'b0, t4_set} < walk_ptr_q) ? e_cur_q[focus_entry.part] :
                                                          e_prev_q[focus_entry.part];
  assign hit_stale = t4_lookup.decay[focus_entry.part] &&
                     ((focus_entry.key[STAMP_W-1:0] != hit_view) || t4_restamp_q[focus_way]);

  slc_tagpipe_decide #(
    .SLICE_BITS (SLICE_BITS),
    .HAS_STAMP  (HAS_STAMP)
  ) u_decide (
    .op_i                (t4_op_q),
    .hazard_i            (t4_hazard),
    .lookup_i            (t4_lookup),
    .tag_err_i           (t4_err),
    .focus_way_i         (focus_way),
    .focus_entry_i       (focus_entry),
    .hit_stale_i         (hit_stale),
    .hit_view_i          (hit_view),
    .flush_sel_i         (flush_sel_i),
    .mshr_free_valid_i   (mshr_free_valid),
    .mshr_free_index_i   (mshr_free_index),
    .wb_free_valid_i     (wb_valid),
    .wb_free_index_i     (wb_index),
    .excl_live_i         (excl_live),
    .mshr_freed_recent_i (mshr_freed_recent),
    .any_freed_recent_i  (any_freed_recent),
    .decision_o          (decision)
  );

  assign t4_stall = excl_wait;

  // EPOCH VIEW
  // The walk step of set 0 starts a pass when it moves from T3 to T4: the epochs the lookup
  // read for it in that cycle become E_cur, and no set has been walked in the new pass yet.
  // Every set but 0 keeps its view, because the old E_cur becomes E_prev, and an op of set 0
  // behind that step takes the walked view. A walk step behind it thus reads the new pair.
  logic pass_start;

  assign pass_start = HAS_STAMP && t3_move && (t3_op_q.op == OP_WALK) && (t3_set == '0);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      e_cur_q      <= '0;
      e_prev_q     <= '0;
      walk_ptr_q   <= (SET_W + 1)'(SETS);
      pass_start_q <= 1'b0;
    end else begin
      pass_start_q <= pass_start;
      if (pass_start) begin
        e_prev_q   <= e_cur_q;
        e_cur_q    <= tables_i.epoch;
        walk_ptr_q <= '0;
      end else if (HAS_STAMP && commit_fire && (t4_op_q.op == OP_WALK)) begin
        walk_ptr_q <= {1'b0, t4_set} + 1'b1;
      end
    end
  end

  assign pass_start_o = pass_start_q;

  // Set write and PLRU write, performed in the cycle after the commit
  assign set_write = commit_fire && decision.set_write;

  slc_tagpipe_setwr u_setwr (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .plru_write_i  (commit_fire && decision.plru_write),
    .set_i         (t4_set),
    .words_i       (t4_words),
    .restamp_i     ((decision.restamp ? t4_lookup.restamp : '0) | t4_restamp_q),
    .clear_i       (decision.clear_set),
    .entry_write_i (decision.entry_write),
    .way_i         (decision.way),
    .entry_i       (decision.new_entry),
    .plru_touch_i  (decision.plru_touch),
    .plru_i        (t4_lookup.plru),
    .tag_wdata_o   (tag_wdata),
    .restamp_o     (write_restamp),
    .plru_we_o     (plru_we),
    .plru_waddr_o  (plru_waddr),
    .plru_wdata_o  (plru_wdata)
  );

  // REQUEST FIELDS
  // The table is read for the op in T3 in every cycle, so the word arrives in the first T4
  // cycle and is held from then on. The commit record and the exclusive monitor thus take
  // the fields from flops. The monitor reads the held copy only, so an exclusive op still
  // spends at least two cycles in T4.
  req_fields_t field_word;
  req_fields_t t4_fields_q;

  slc_tagpipe_fields u_fields (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .read_slot_o    (read_slot),
    .store_i        (req_take),
    .store_slot_i   (issue_op.req.slot),
    .store_fields_i (req_fields),
    .take_read_i    (req_read_take),
    .read_i         (t3_valid_q),
    .read_slot_i    (t3_op_q.req.slot),
    .fields_o       (field_word),
    .crit_slot_i    (t3_op_q.req.slot[SLOT_W-2:0]),
    .crit_beat_o    (t3_crit_beat),
    .release_i      (commit_fire && (t4_op_q.op == OP_READ) && !decision.park),
    .release_slot_i (t4_op_q.req.slot)
  );

  always_ff @(posedge clk_i) begin
    if (t4_first_q) t4_fields_q <= field_word;
  end

  assign t4_fields = t4_first_q ? field_word : t4_fields_q;

  assign excl_wait = t4_op_q.req.excl && op_is_request(t4_op_q.op) && t4_first_q;

  // EXCLUSIVE MONITOR
  slc_excl #(
    .ENTRIES    (EXCL_ENTRIES),
    .SLICE_BITS (SLICE_BITS)
  ) u_excl (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .port_i        (t4_fields_q.port),
    .id_i          (t4_fields_q.id),
    .line_i        (t4_op_q.req.line),
    .live_o        (excl_live),
    .set_valid_i   (commit_fire && decision.excl_set),
    .clear_valid_i (commit_fire && decision.excl_clear)
  );

  // T4 LAUNCH
  // Every term is a flop, because the launch reaches the bank group registers of the data
  // unit in this cycle. It is offered in every T4 cycle of a non-exclusive read that hit at
  // T3, also one that will merge, forward or park, except in the cycle after a commit that
  // gave the data unit an op other than a rewrite or a scrub. The data unit keeps the beat
  // only when the commit record of the next cycle is that read hit, and lets it pass a
  // rewrite or scrub that has not started. The read hit flag has its own flop, loaded with
  // T4, so that the valid is one gate behind two flops.
  logic launch_hit_q;  // T4 holds a non-exclusive read that hit at T3
  logic data_op_q;     // the last cycle committed a data op that a launch may not pass
  logic read_ahead_q;  // a non-exclusive read was at T0, T1 or T2 in the last cycle

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      launch_hit_q <= 1'b0;
    end else if (t4_free) begin
      launch_hit_q <= t3_move && (t3_op_q.op == OP_READ) && !t3_op_q.req.excl && t3_hit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      data_op_q    <= 1'b0;
      read_ahead_q <= 1'b0;
    end else begin
      data_op_q    <= commit_fire && sends_data_op(decision) && !rewrites_data(decision);
      read_ahead_q <= (req_valid_i && !req_i.write && !req_i.excl) ||
                      (t1_valid_q && (t1_op_q.op == OP_READ) && !t1_op_q.req.excl) ||
                      (t2_valid_q && (t2_op_q.op == OP_READ) && !t2_op_q.req.excl);
    end
  end

  assign launch_o = '{
      valid: launch_hit_q && !data_op_q,
      set: t4_set,
      way: t4_lookup.hit_way,
      beat: t4_crit_beat_q
    };

  // The data unit holds the start of a rewrite or scrub for a read that may launch soon.
  assign read_ahead_o = read_ahead_q;

  // COMMIT OUTPUTS
  slc_tagpipe_commit #(
    .SLICE_BITS (SLICE_BITS),
    .HAS_STAMP  (HAS_STAMP)
  ) u_commit (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .slice_index_i (slice_index_i),
    .fire_i        (commit_fire),
    .op_i          (t4_op_q),
    .decision_i    (decision),
    .tag_err_i     (t4_err),
    .focus_entry_i (focus_entry),
    .fields_i      (t4_fields),
    .commit_o      (commit_o),
    .ack_valid_o   (ack_valid_o),
    .ack_o         (ack_o),
    .occ_evt_o     (occ_evt_o),
    .err_evt_o     (err_evt_o)
  );

  // ASSERTIONS
  logic [WAYS-1:0] t4_victim_ways;

  assign t4_victim_ways = WAYS'(1) << decision.way;

  logic [WAYS-1:0] t4_valid_ways;
  logic [WAYS-1:0] new_valid_ways;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      t4_valid_ways[way]  = t4_words[way].entry.valid;
      new_valid_ways[way] = t4_words[way].entry.valid;
      if (decision.entry_write && (decision.way == WAY_W'(way))) begin
        new_valid_ways[way] = decision.new_entry.valid;
      end
      if (decision.clear_set) new_valid_ways[way] = 1'b0;
    end
  end

  // verilog_format: off
  `SLC_ASSERT(victim_not_fill_pending_a,
              commit_fire && decision.ev_install |->
              (t4_victim_ways & t4_hazard.fill_pending) == '0)
  `SLC_ASSERT(victim_in_mask_a,
              commit_fire && decision.ev_install |-> (t4_victim_ways & t4_lookup.mask) != '0)
  `SLC_ASSERT(commit_needs_data_ready_a, commit_fire |-> data_ready_i)
  `SLC_ASSERT(one_reader_a, !(tag_read_q && tag_reread_q))
  `SLC_ASSERT(t2_word_before_move_a, t2_move && t2_needs_data |-> t2_word_q)
  `SLC_ASSERT(t1_read_before_move_a,
              t1_move && t1_reads |-> tag_read_q && (tag_addr == t1_set))
  `SLC_ASSERT(focus_is_decided_way_a,
              commit_fire && !decision.entry_write &&
              (decision.scrub || (decision.outcome inside {OUT_RD_HIT, OUT_WR_HIT, OUT_INSTALL,
                                                           OUT_RCW}) ||
               (t4_lookup.hit && (decision.outcome inside {OUT_RD_MERGE, OUT_WR_MERGE}))) |->
              focus_way == decision.way)
  `SLC_ASSERT(focus_is_victim_a, commit_fire && decision.ev_install |-> focus_way == decision.way)
  `SLC_ASSERT(flush_sel_stable_a, t3_valid_q && (t3_op_q.op == OP_FLUSH) |-> $stable(flush_sel_i))
  `SLC_ASSERT(walk_pointer_range_a, walk_ptr_q <= (SET_W + 1)'(SETS))
  `SLC_ASSERT(same_set_behind_walk_a, t3_valid_q && t4_valid_q && (t3_set == t4_set) |->
                                      (t4_op_q.op == OP_WALK) && op_is_request(t3_op_q.op))
  `SLC_ASSERT(walk_write_is_set_write_a, commit_fire && walk_write |-> set_write)
  `SLC_ASSERT(stale_of_written_set_a, t2_stale_q |-> t2_valid_q && (tag_addr == t2_set))
  `SLC_ASSERT(walk_record_on_request_a, t3_valid_q && ((t3_restamp_q | t3_known_q) != '0) |->
                                        op_is_request(t3_op_q.op))
  `SLC_ASSERT(walk_yields_once_a, walk_yield_arm |-> t4_first_q)
  `SLC_COVER(request_behind_walk_c, t3_valid_q && t4_valid_q && (t3_set == t4_set))
  `SLC_COVER(request_restamp_in_t3_c, t3_move && t3_walk_write && (walk_restamp != '0))
  `SLC_COVER(request_restamp_at_commit_c, t2_move && t2_walk_write && (walk_restamp != '0))
  `SLC_COVER(request_restamp_at_write_c, t2_move && t2_stale_q && (write_restamp != '0))
  `SLC_COVER(request_rereads_written_set_c, t2_stale_q && !t2_move)
  `SLC_COVER(request_knows_walk_error_c, t3_move && (t3_known != '0))
  `SLC_COVER(walk_yields_c, t4_commit_ok && data_ready_i && !commit_go)
  `SLC_ASSERT(pass_start_in_t4_a,
              pass_start_o |-> t4_valid_q && (t4_op_q.op == OP_WALK) && (t4_set == '0))
  `SLC_ASSERT(launch_hit_a, launch_hit_q == (t4_valid_q && (t4_op_q.op == OP_READ) &&
                                             !t4_op_q.req.excl && t4_lookup.hit))
  `SLC_ASSERT(lookup_valid_a, lookup_valid_o == (t1_valid_q && op_is_request(t1_op_q.op)))
  `SLC_ASSERT(keeper_is_flush_a, t4_valid_q && t4_op_q.keeper |-> t4_op_q.op == OP_FLUSH)
  `SLC_ASSERT(flush_removes_one_a,
              commit_fire && (t4_op_q.op == OP_FLUSH) |-> $onehot0(t4_valid_ways & ~new_valid_ways))
  // verilog_format: on

endmodule
