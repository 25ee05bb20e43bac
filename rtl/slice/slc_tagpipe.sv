// Slice tag pipeline: issue, stage records, hazard tracking, epoch view and commit control,
// around the set store, lookup, decision, commit record, set write and field table units.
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
  output data_launch_t        launch_o
);

  `include "slc_assert.svh"

  localparam int unsigned InflightW = 3;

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
  hazard_t         t3_hazard_q;
  logic            t3_fix;        // the set spends this cycle on a correction

  logic            t4_valid_q;
  pipe_op_t        t4_op_q;
  hazard_t         t4_hazard_q;
  tag_word_set_t   t4_words;
  lookup_t         t4_lookup;     // lookup record of the op in T4, held by the lookup unit
  tag_err_t        t4_err;
  logic            t4_first_q;    // first cycle of the op in T4
  logic            t4_crit_beat_q;
  logic            t3_crit_beat;
  logic            t3_hit;        // the op in T3 hits
  req_fields_t     t4_fields;     // request fields of the op in T4

  logic            mshr_freed_recent_q;
  logic            any_freed_recent_q;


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
  logic excl_live;

  // Releases, widened so that any index can select them
  logic [(1 << MSHR_W)-1:0] mshr_freed_ext;
  logic [(1 << WB_W)-1:0]   wb_freed_ext;

  assign mshr_freed_ext = {{((1 << MSHR_W) - MSHRS){1'b0}}, mshr_freed_i};
  assign wb_freed_ext   = {{((1 << WB_W) - WBS){1'b0}}, wb_freed_i};

  function automatic hazard_t track(hazard_t hazard);
    hazard_t result;
    result = hazard;
    if (mshr_freed_ext[hazard.mshr_index]) result.mshr_hit = 1'b0;
    if (hazard.wb_hit && wb_freed_ext[hazard.wb_index]) result.wb_freed = 1'b1;
    return result;
  endfunction

  // Every move is split into the part known from the stage flops and the part that waits
  // for data_ready_i, so the late ready passes one AND-OR before the T3 and T4 set loads.
  logic t4_commit_ok;    // T4 commits if the data unit is ready
  logic t3_can;
  logic t3_move_now;
  logic t3_move_ready;   // moves if T4 commits
  logic t2_can;
  logic t2_move_now;
  logic t2_move_ready;

  assign t4_commit_ok = t4_valid_q && !t4_stall;
  assign commit_fire  = t4_commit_ok && data_ready_i;
  assign t4_free      = !t4_valid_q || commit_fire;

  assign t3_can        = t3_valid_q && !t3_fix;
  assign t3_move_now   = t3_can && !t4_valid_q;
  assign t3_move_ready = t3_can && t4_commit_ok;
  assign t3_move       = t3_move_now || (t3_move_ready && data_ready_i);
  assign t3_free       = !t3_valid_q || t3_move;

  assign t2_needs_data = op_reads_tags(t2_op_q.op);
  assign t2_can        = t2_valid_q && (!t2_needs_data || t2_word_q);
  assign t2_move_now   = t2_can && (!t3_valid_q || t3_move_now);
  assign t2_move_ready = t2_can && t3_move_ready;
  assign t2_move       = t2_move_now || (t2_move_ready && data_ready_i);
  assign t2_free       = !t2_valid_q || t2_move;

  assign t1_reads = op_reads_tags(t1_op_q.op);
  assign t1_move  = t1_valid_q && t2_free && (!t1_reads || tag_read_q);
  assign t1_free  = !t1_valid_q || t1_move;

  // LANDINGS
  // Every ready is the empty flag of a landing. An input that finds its landing empty goes
  // straight into the arbiter below and lands only if it does not issue.
  typedef struct packed {
    req_t        req;
    req_fields_t fields;
  } req_land_t;

  typedef struct packed {
    maint_op_t step;
    logic      keeper;
  } maint_land_t;

  logic         req_valid;
  req_land_t    req_land;
  logic         req_landed;
  logic         req_take;
  logic         install_valid;
  install_req_t install_op;
  logic         install_landed;
  logic         install_take;
  logic         rcw_valid;
  rcw_req_t     rcw_op;
  logic         rcw_landed;
  logic         rcw_take;
  logic         maint_valid;
  maint_land_t  maint_land;
  logic         maint_landed;
  logic         maint_take;
  logic         maint_urgent_q;  // a landed walk step has fallen behind its schedule
  logic         maint_urgent;

  slc_tagpipe_land #(
    .T(req_land_t)
  ) u_req_land (
    .clk_i    (clk_i),
    .rst_ni   (rst_n),
    .valid_i  (req_valid_i),
    .ready_o  (req_ready_o),
    .data_i   ('{req: req_i, fields: req_fields_i}),
    .valid_o  (req_valid),
    .data_o   (req_land),
    .landed_o (req_landed),
    .take_i   (req_take)
  );

  slc_tagpipe_land #(
    .T(install_req_t)
  ) u_install_land (
    .clk_i    (clk_i),
    .rst_ni   (rst_n),
    .valid_i  (install_valid_i),
    .ready_o  (install_ready_o),
    .data_i   (install_i),
    .valid_o  (install_valid),
    .data_o   (install_op),
    .landed_o (install_landed),
    .take_i   (install_take)
  );

  slc_tagpipe_land #(
    .T(rcw_req_t)
  ) u_rcw_land (
    .clk_i    (clk_i),
    .rst_ni   (rst_n),
    .valid_i  (rcw_valid_i),
    .ready_o  (rcw_ready_o),
    .data_i   (rcw_i),
    .valid_o  (rcw_valid),
    .data_o   (rcw_op),
    .landed_o (rcw_landed),
    .take_i   (rcw_take)
  );

  slc_tagpipe_land #(
    .T(maint_land_t)
  ) u_maint_land (
    .clk_i    (clk_i),
    .rst_ni   (rst_n),
    .valid_i  (maint_valid_i),
    .ready_o  (maint_ready_o),
    .data_i   ('{step: maint_i, keeper: maint_keeper_i}),
    .valid_o  (maint_valid),
    .data_o   (maint_land),
    .landed_o (maint_landed),
    .take_i   (maint_take)
  );

  // A landed walk step on schedule turns urgent once the walker is behind, so that it does not
  // keep waiting for an idle slot. The walker shows its urgency on maint_i in every cycle,
  // valid or not, because the last step of a pass has no step behind it.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      maint_urgent_q <= 1'b0;
    end else if (!maint_landed || maint_take) begin
      maint_urgent_q <= 1'b0;
    end else if (maint_i.urgent) begin
      maint_urgent_q <= 1'b1;
    end
  end

  assign maint_urgent = maint_land.step.urgent || maint_urgent_q;

  // The MSHRs mark an install dirty from the cycle after a write merge into it is on
  // commit_o, and a landed install misses every merge after it landed. The merges of the
  // last cycle and, while an install waits here, of every cycle since are added to it.
  logic              merge_q;       // commit_o carries a write merge
  logic [MSHR_W-1:0] merge_mshr_q;
  logic              merge_now;
  logic              install_dirty_q;
  logic              install_dirty;

  assign merge_now = commit_fire && (decision.outcome == OUT_WR_MERGE);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      merge_q         <= 1'b0;
      merge_mshr_q    <= '0;
      install_dirty_q <= 1'b0;
    end else begin
      merge_q      <= merge_now;
      merge_mshr_q <= decision.mshr;
      if (install_landed) begin
        install_dirty_q <= install_dirty_q || (merge_now && (decision.mshr == install_op.mshr));
      end else begin
        install_dirty_q <= (merge_q && (merge_mshr_q == install_i.mshr)) ||
                           (merge_now && (decision.mshr == install_i.mshr));
      end
    end
  end

  assign install_dirty = install_op.dirty ||
                         (install_landed ? install_dirty_q :
                                           (merge_q && (merge_mshr_q == install_op.mshr)));

  // T0 ISSUE
  // An op is held while any op of its set is in T1-T4. A set write scheduled at T4 is
  // performed in the next cycle, before any younger op can read, so the T4 compare covers it.
  logic             replay_valid;
  logic [REPLAY_W-1:0] replay_entry;
  line_addr_t       replay_line;
  replay_payload_t  replay_payload;
  logic [SET_W-1:0] replay_set;
  logic [REPLAY_W:0] replay_count;
  logic [SET_W-1:0] req_set;
  logic             install_go;
  logic             replay_go;
  logic             rcw_go;
  logic             maint_go;
  logic             maint_first;  // ahead of new requests
  logic             new_go;
  logic             credit_ok;
  logic [InflightW-1:0] new_inflight;
  pipe_op_t         issue_op;
  logic             issue_valid;
  logic             issue_replay;
  logic [SLOT_W-1:0] read_slot;

  function automatic logic held(logic [SET_W-1:0] set);
    return (t1_valid_q && t1_set == set) || (t2_valid_q && t2_set == set) ||
           (t3_valid_q && t3_set == set) || (t4_valid_q && t4_set == set);
  endfunction

  function automatic logic new_request(logic valid, op_e op, logic replay);
    return valid && op_is_request(op) && !replay;
  endfunction

  assign req_set = set_of(req_land.req.line, SLICE_BITS);

  // Park credit: every new request in T1-T4 may still need a replay entry. A landed request
  // takes neither a replay credit nor a read slot before it issues, and it is checked here
  // like one that arrives straight, so the landing needs no credit of its own.
  assign new_inflight = InflightW'(new_request(t1_valid_q, t1_op_q.op, t1_op_q.replay)) +
                        InflightW'(new_request(t2_valid_q, t2_op_q.op, t2_op_q.replay)) +
                        InflightW'(new_request(t3_valid_q, t3_op_q.op, t3_op_q.replay)) +
                        InflightW'(new_request(t4_valid_q, t4_op_q.op, t4_op_q.replay));
  assign credit_ok = (REPLAY_W + 2)'(replay_count) + (REPLAY_W + 2)'(new_inflight) <
                     (REPLAY_W + 2)'(REPLAYS);

  assign install_go = install_valid && !held(install_op.set);
  assign replay_go  = replay_valid && !held(replay_set);
  assign rcw_go     = rcw_valid && !held(rcw_op.set);
  assign maint_go   = maint_valid && !held(maint_land.step.set);
  assign new_go     = req_valid && init_done_i && credit_ok && !held(req_set);

  // A walk step on schedule takes only a slot that no new request can use.
  assign maint_first = maint_go && ((maint_land.step.op != OP_WALK) || maint_urgent);

  assign install_take = t1_free && install_go;
  assign issue_replay = t1_free && !install_go && replay_go;
  assign rcw_take     = t1_free && !install_go && !replay_go && rcw_go;
  assign req_take     = t1_free && !install_go && !replay_go && !rcw_go && !maint_first && new_go;
  assign maint_take   = t1_free && !install_go && !replay_go && !rcw_go && maint_go &&
                        (maint_first || !new_go);
  assign issue_valid  = install_take || issue_replay || rcw_take || maint_take || req_take;

  always_comb begin
    issue_op = '0;
    if (install_go) begin
      issue_op.op         = OP_INSTALL;
      issue_op.way        = install_op.way;
      issue_op.mshr       = install_op.mshr;
      issue_op.fill_dirty = install_dirty;
      issue_op.fill_error = install_op.error;
      issue_op.req.line   = install_op.line;
      issue_op.req.part   = install_op.part;
    end else if (replay_go) begin
      issue_op.op       = OP_READ;
      issue_op.replay   = 1'b1;
      issue_op.entry    = replay_entry;
      issue_op.req.line = replay_line;
    end else if (rcw_go) begin
      issue_op.op       = OP_RCW;
      issue_op.way      = rcw_op.way;
      issue_op.req.line = rcw_op.line;
    end else if (maint_take) begin
      issue_op.op       = maint_land.step.op;
      issue_op.req.line = set_line(maint_land.step.set, SLICE_BITS);
      issue_op.way      = maint_land.step.scrub_way;
      issue_op.scrub    = maint_land.step.scrub && (maint_land.step.op == OP_WALK);
      issue_op.keeper   = maint_land.keeper && (maint_land.step.op == OP_FLUSH);
    end else begin
      issue_op.op  = req_land.req.write ? OP_WRITE : OP_READ;
      issue_op.req = req_land.req;
      if (!req_land.req.write) issue_op.req.slot = read_slot;
    end
  end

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
    .t3_fix_o     (t3_fix),
    .t3_entries_o (t3_entries),
    .t3_plru_o    (t3_plru),
    .t3_move_i    (t3_move),
    .t4_words_o   (t4_words),
    .t4_err_o     (t4_err)
  );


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
  // The MSHR and write-back CAMs take the line of the op in T1 and register their answer,
  // which arrives in the op's first T2 cycle and is kept here while the op stays in T2. An
  // answer leaves out the releases of its lookup cycle and the commit on commit_o in that
  // cycle. Releases from the op's first T2 cycle on are tracked here, and an op of a set being
  // decided is held at T0, so no op can see stale state. The replay queue's CAM answers for
  // the op in T2 in every cycle.
  logic    t2_first_q;  // the CAMs answer for the op in T2
  hazard_t t2_cam;
  hazard_t t2_cam_q;
  hazard_t t2_hazard;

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

  always_comb begin
    t2_cam = '0;
    if (op_is_request(t2_op_q.op)) begin
      t2_cam.mshr_hit          = mshr_cam_i.hit;
      t2_cam.mshr_index        = mshr_cam_i.index;
      t2_cam.mshr_has_reads    = mshr_cam_i.has_reads;
      t2_cam.mshr_targets_full = mshr_cam_i.targets_full;
      t2_cam.mshr_noalloc      = mshr_cam_i.noalloc;
      t2_cam.fill_pending      = mshr_cam_i.fill_pending;
      t2_cam.wb_hit            = wb_cam_i.hit;
      t2_cam.wb_index          = wb_cam_i.index;
      t2_cam.wb_full_line      = wb_cam_i.full_line;
    end
    if (op_is_maint(t2_op_q.op)) t2_cam.fill_pending = mshr_cam_i.fill_pending;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      t2_first_q <= 1'b0;
    end else begin
      t2_first_q <= t1_move;
    end
  end

  always_ff @(posedge clk_i) begin
    t2_cam_q <= track(t2_first_q ? t2_cam : t2_cam_q);
  end

  always_comb begin
    t2_hazard = t2_first_q ? t2_cam : t2_cam_q;
    if (op_is_request(t2_op_q.op)) t2_hazard.parked = replay_match;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      t3_valid_q <= 1'b0;
    end else if (t3_free) begin
      t3_valid_q <= t2_move;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_move) begin
      t3_op_q     <= t2_op_q;
      t3_hazard_q <= track(t2_hazard);
    end else begin
      t3_hazard_q <= track(t3_hazard_q);
    end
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
    .hazard_i         (t3_hazard_q),
    .tables_i         (tables_i),
    .entries_i        (t3_entries),
    .plru_i           (t3_plru),
    .flush_sel_i      (flush_sel_i),
    .replay_older_i   (replay_older),
    .e_cur_i          (e_cur_q),
    .e_prev_i         (e_prev_q),
    .walk_ptr_i       (walk_ptr_q),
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
      t4_hazard_q    <= track(t3_hazard_q);
    end else begin
      t4_hazard_q <= track(t4_hazard_q);
    end
  end

  // T4 COMMIT
  hazard_t    t4_hazard;
  logic [WAY_W-1:0] focus_way;    // the one way a decision or record reads
  tag_entry_t focus_entry;

  assign t4_hazard = track(t4_hazard_q);

  // FREE ENTRIES AND KEPT ENTRY
  // The free vectors are held here and picked from at T4. A write-back release can be kept
  // for one waiter, which only that owner sees: the flush step marked at issue or the replay
  // of the parked op it was kept for. Every other op sees the free vector, which leaves it out.
  logic                mshr_free_valid;
  logic [MSHR_W-1:0]   mshr_free_index;
  logic                wb_free_valid;
  logic [WB_W-1:0]     wb_free_index;
  logic                kept_valid;
  logic [WB_W-1:0]     kept_index;
  logic                kept_flush;
  logic [REPLAY_W-1:0] kept_entry;
  logic                grant_replay;
  logic [WBS-1:0]      wb_spare;
  logic                keep_replay_valid;
  logic [REPLAY_W-1:0] keep_replay_entry;
  logic                keep_owner;
  logic                wb_valid;
  logic [WB_W-1:0]     wb_index;

  slc_tagpipe_alloc u_alloc (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .mshr_freed_i      (mshr_freed_i),
    .wb_freed_i        (wb_freed_i),
    .mshr_take_i       (commit_fire && decision.alloc_mshr),
    .mshr_take_index_i (decision.mshr),
    .wb_take_i         (commit_fire && decision.alloc_wb),
    .wb_take_index_i   (decision.wb),
    .owner_commit_i    (commit_fire && keep_owner),
    .mshr_merge_i      (commit_fire && (decision.outcome == OUT_RD_MERGE)),
    .mshr_merge_index_i(decision.mshr),
    .wb_forward_i      (commit_fire && (decision.outcome == OUT_RD_FORWARD)),
    .wb_forward_index_i(decision.wb),
    .mshr_free_valid_o (mshr_free_valid),
    .mshr_free_index_o (mshr_free_index),
    .wb_free_valid_o   (wb_free_valid),
    .wb_free_index_o   (wb_free_index),
    .flush_wait_i      (flush_wait_i),
    .replay_wait_i     (keep_replay_valid),
    .replay_entry_i    (keep_replay_entry),
    .kept_valid_o      (kept_valid),
    .kept_index_o      (kept_index),
    .kept_flush_o      (kept_flush),
    .kept_entry_o      (kept_entry),
    .grant_flush_o     (grant_flush_o),
    .grant_replay_o    (grant_replay),
    .spare_o           (wb_spare)
  );

  assign keep_owner = kept_valid && (kept_flush ? t4_op_q.keeper :
                                     (t4_op_q.replay && (t4_op_q.entry == kept_entry)));
  assign wb_valid   = keep_owner || wb_free_valid;
  assign wb_index   = keep_owner ? kept_index : wb_free_index;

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
  // only for the set of a walk step, and an op of that set is held at T0. A pass start moves
  // every other set from E_cur to E_prev, which then holds the same epochs.
  logic [EPOCH_W-1:0] hit_view;
  logic               hit_stale;

  assign hit_view  = ({1'b0, t4_set} < walk_ptr_q) ? e_cur_q[focus_entry.part] :
                                                          e_prev_q[focus_entry.part];
  assign hit_stale = t4_lookup.decay[focus_entry.part] &&
                     (focus_entry.key[STAMP_W-1:0] != hit_view);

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
    .mshr_freed_recent_i (mshr_freed_recent_q),
    .any_freed_recent_i  (any_freed_recent_q),
    .decision_o          (decision)
  );

  assign t4_stall = excl_wait;

  // EPOCH VIEW
  // The walk step of set 0 starts a pass when it moves from T3 to T4: the epochs the lookup
  // read for it in that cycle become E_cur, and no set has been walked in the new pass yet.
  // Every set but 0 keeps its view, because the old E_cur becomes E_prev, and ops of set 0
  // are held at T0 until that step commits. A walk step behind it thus reads the new pair.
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
    .restamp_i     (decision.restamp ? t4_lookup.restamp : '0),
    .clear_i       (decision.clear_set),
    .entry_write_i (decision.entry_write),
    .way_i         (decision.way),
    .entry_i       (decision.new_entry),
    .plru_touch_i  (decision.plru_touch),
    .plru_i        (t4_lookup.plru),
    .tag_wdata_o   (tag_wdata),
    .plru_we_o     (plru_we),
    .plru_waddr_o  (plru_waddr),
    .plru_wdata_o  (plru_wdata)
  );

  // REPLAY QUEUE
  logic                keep_candidate_valid;
  logic [REPLAY_W-1:0] keep_candidate_entry;

  slc_replay #(
    .SLICE_BITS(SLICE_BITS)
  ) u_replay (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .park_valid_i    (commit_fire && decision.park),
    .park_new_i      (!t4_op_q.replay),
    .park_entry_i    (t4_op_q.entry),
    .park_req_i      (t4_op_q.req),
    .park_wait_i     (decision.wait_kind),
    .park_index_i    (decision.wait_index),
    .park_woken_i    (decision.woken),
    .park_wb_i       (decision.wait_wb),
    .release_valid_i (commit_fire && t4_op_q.replay && !decision.park),
    .release_entry_i (t4_op_q.entry),
    .issue_valid_o   (replay_valid),
    .issue_entry_o   (replay_entry),
    .issue_line_o    (replay_line),
    .issue_set_o     (replay_set),
    .issue_ready_i   (issue_replay),
    .payload_o       (replay_payload),
    .cam_line_i      (t2_op_q.req.line),
    .cam_replay_i    (t2_op_q.replay),
    .cam_entry_i     (t2_op_q.entry),
    .cam_match_o     (replay_match),
    .older_o         (replay_older),
    .mshr_freed_i    (mshr_freed_i),
    .wb_freed_i      (wb_freed_i),
    .wb_spare_i      (wb_spare),
    .keep_wake_i     (grant_replay),
    .keep_wake_entry_i (kept_entry),
    .keep_valid_o    (keep_candidate_valid),
    .keep_entry_o    (keep_candidate_entry),
    .count_o         (replay_count)
  );

  // A parked op in T4 gets no new keep, so that a keep never outlives its owner's commit.
  assign keep_replay_valid = keep_candidate_valid &&
                             !(t4_valid_q && t4_op_q.replay &&
                               (t4_op_q.entry == keep_candidate_entry));
  assign keep_replay_entry = keep_candidate_entry;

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
    .store_fields_i (req_land.fields),
    .take_read_i    (req_take && !req_land.req.write),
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
  // gave the data unit an op. The data unit keeps the beat only when the commit record of
  // the next cycle is that read hit. The read hit flag has its own flop, loaded with T4, so
  // that the valid is one gate behind two flops.
  logic launch_hit_q;  // T4 holds a non-exclusive read that hit at T3
  logic data_op_q;     // the last cycle committed a data op

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      launch_hit_q <= 1'b0;
    end else if (t4_free) begin
      launch_hit_q <= t3_move && (t3_op_q.op == OP_READ) && !t3_op_q.req.excl && t3_hit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      data_op_q <= 1'b0;
    end else begin
      data_op_q <= commit_fire && sends_data_op(decision);
    end
  end

  assign launch_o = '{
      valid: launch_hit_q && !data_op_q,
      set: t4_set,
      way: t4_lookup.hit_way,
      beat: t4_crit_beat_q
    };

  // COMMIT OUTPUTS
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      mshr_freed_recent_q <= 1'b0;
      any_freed_recent_q  <= 1'b0;
    end else begin
      mshr_freed_recent_q <= |mshr_freed_i;
      any_freed_recent_q  <= (|mshr_freed_i) || (|wb_spare);
    end
  end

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
              (t4_victim_ways & t4_hazard_q.fill_pending) == '0)
  `SLC_ASSERT(victim_in_mask_a,
              commit_fire && decision.ev_install |-> (t4_victim_ways & t4_lookup.mask) != '0)
  `SLC_ASSERT(commit_needs_data_ready_a, commit_fire |-> data_ready_i)
  `SLC_ASSERT(one_issue_a,
              $onehot0({install_take, issue_replay, rcw_take, maint_take, req_take}))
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
  `SLC_ASSERT(request_port_in_range_a, req_valid_i |-> 32'(req_fields_i.port) < NUM_PORTS)
  `SLC_ASSERT(new_park_has_entry_a,
              commit_fire && decision.park && !t4_op_q.replay |-> replay_count < (REPLAY_W + 1)'(REPLAYS))
  `SLC_ASSERT(no_request_before_init_a, !init_done_i |-> !req_take)
  `SLC_ASSERT(flush_sel_stable_a, t3_valid_q && (t3_op_q.op == OP_FLUSH) |-> $stable(flush_sel_i))
  `SLC_ASSERT(walk_pointer_range_a, walk_ptr_q <= (SET_W + 1)'(SETS))
  `SLC_ASSERT(pass_start_in_t4_a,
              pass_start_o |-> t4_valid_q && (t4_op_q.op == OP_WALK) && (t4_set == '0))
  `SLC_ASSERT(walk_on_schedule_idle_a,
              maint_take && (maint_land.step.op == OP_WALK) && !maint_urgent |-> !new_go)
  `SLC_ASSERT(kept_only_for_owner_a,
              commit_fire && decision.alloc_wb && kept_valid && (decision.wb == kept_index) |->
              keep_owner)
  `SLC_ASSERT(owner_uses_kept_a, commit_fire && decision.alloc_wb && keep_owner |->
                                 decision.wb == kept_index)
  `SLC_ASSERT(launch_hit_a, launch_hit_q == (t4_valid_q && (t4_op_q.op == OP_READ) &&
                                             !t4_op_q.req.excl && t4_lookup.hit))
  `SLC_ASSERT(lookup_valid_a, lookup_valid_o == (t1_valid_q && op_is_request(t1_op_q.op)))
  `SLC_ASSERT(keeper_is_flush_a, t4_valid_q && t4_op_q.keeper |-> t4_op_q.op == OP_FLUSH)
  `SLC_COVER(req_landed_issue_c, req_landed && req_take)
  `SLC_COVER(install_landed_issue_c, install_landed && install_take)
  `SLC_COVER(rcw_landed_issue_c, rcw_landed && rcw_take)
  `SLC_COVER(maint_landed_issue_c, maint_landed && maint_take)
  `SLC_COVER(walk_landed_urgent_c, maint_landed && maint_take && maint_urgent_q)
  `SLC_COVER(walk_landed_urgent_alone_c, maint_landed && !maint_valid_i && maint_i.urgent &&
                                         (maint_land.step.op == OP_WALK) && !maint_urgent)
  `SLC_ASSERT(flush_removes_one_a,
              commit_fire && (t4_op_q.op == OP_FLUSH) |-> $onehot0(t4_valid_ways & ~new_valid_ways))
  // verilog_format: on

endmodule
