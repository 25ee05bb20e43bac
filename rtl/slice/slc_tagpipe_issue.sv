// Landings of the tag pipeline's issue sources and the T0 pick of one op.
module slc_tagpipe_issue
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
#(
  parameter int unsigned NUM_PORTS  = 4,
  parameter int unsigned SLICE_BITS = 3,
  parameter int unsigned STAGES     = 4   // T1-T4, T1 first
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // Issue sources
  input  logic                          req_valid_i,
  output logic                          req_ready_o,
  input  req_t                          req_i,
  input  req_fields_t                   req_fields_i,
  input  logic                          install_valid_i,
  output logic                          install_ready_o,
  input  install_req_t                  install_i,
  input  logic                          rcw_valid_i,
  output logic                          rcw_ready_o,
  input  rcw_req_t                      rcw_i,
  input  logic                          maint_valid_i,
  output logic                          maint_ready_o,
  input  maint_op_t                     maint_i,
  input  logic                          maint_keeper_i,
  input  logic                          init_done_i,

  // Ops in T1-T4
  input  logic [STAGES-1:0]             stage_valid_i,
  input  logic [STAGES-1:0][SET_W-1:0]  stage_set_i,
  input  op_e  [STAGES-1:0]             stage_op_i,
  input  logic [STAGES-1:0]             stage_replay_i,
  input  logic                          walk_write_i,    // the walk step in T4 writes its set

  // Replay queue head and fill
  input  logic                          replay_valid_i,
  input  logic [REPLAY_W-1:0]           replay_entry_i,
  input  line_addr_t                    replay_line_i,
  input  logic [SET_W-1:0]              replay_set_i,
  input  logic [REPLAY_W:0]             replay_count_i,

  // Free read slot of the field table
  input  logic [SLOT_W-1:0]             read_slot_i,

  // Write merge committed at T4
  input  logic                          merge_i,
  input  logic [MSHR_W-1:0]             merge_mshr_i,

  // Issue into T1
  input  logic                          free_i,          // T1 is free
  output logic                          req_waiting_o,   // a new request could take T1
  output logic                          issue_valid_o,
  output pipe_op_t                      issue_op_o,
  output logic                          issue_replay_o,  // the replay queue head issues
  output logic                          store_o,         // a new request issues
  output logic                          store_read_o,    // a new read issues
  output req_fields_t                   store_fields_o
);

  `include "slc_assert.svh"

  localparam int unsigned InflightW = 3;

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
    .rst_ni   (rst_ni),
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
    .rst_ni   (rst_ni),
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
    .rst_ni   (rst_ni),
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
    .rst_ni   (rst_ni),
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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
  logic              install_dirty_q;
  logic              install_dirty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q         <= 1'b0;
      merge_mshr_q    <= '0;
      install_dirty_q <= 1'b0;
    end else begin
      merge_q      <= merge_i;
      merge_mshr_q <= merge_mshr_i;
      if (install_landed) begin
        install_dirty_q <= install_dirty_q || (merge_i && (merge_mshr_i == install_op.mshr));
      end else begin
        install_dirty_q <= (merge_q && (merge_mshr_q == install_i.mshr)) ||
                           (merge_i && (merge_mshr_i == install_i.mshr));
      end
    end
  end

  assign install_dirty = install_op.dirty ||
                         (install_landed ? install_dirty_q :
                                           (merge_q && (merge_mshr_q == install_op.mshr)));

  // T0 ISSUE
  // An op is held while any op of its set is in T1-T4. A set write scheduled at T4 is
  // performed in the next cycle, before any younger op can read, so the T4 compare covers it.
  // A new request is not held by a walk step of its set, so that a step taken in an idle slot
  // never delays a read hit. The pipe gives such a request the epoch view of the walked set
  // and the step's restamps.
  logic [SET_W-1:0]     req_set;
  logic                 install_go;
  logic                 replay_go;
  logic                 rcw_go;
  logic                 maint_go;
  logic                 maint_first;  // ahead of new requests
  logic                 walk_room;    // a walk step on schedule can't delay a later request
  logic                 new_go;
  logic                 credit_ok;
  logic [InflightW-1:0] new_inflight;
  pipe_op_t             issue_op;
  logic                 issue_valid;
  logic                 issue_replay;

  function automatic logic held(logic [SET_W-1:0] set);
    return (stage_valid_i[0] && stage_set_i[0] == set) ||
           (stage_valid_i[1] && stage_set_i[1] == set) ||
           (stage_valid_i[2] && stage_set_i[2] == set) ||
           (stage_valid_i[3] && stage_set_i[3] == set);
  endfunction

  function automatic logic held_request(logic [SET_W-1:0] set);
    return (stage_valid_i[0] && stage_op_i[0] != OP_WALK && stage_set_i[0] == set) ||
           (stage_valid_i[1] && stage_op_i[1] != OP_WALK && stage_set_i[1] == set) ||
           (stage_valid_i[2] && stage_op_i[2] != OP_WALK && stage_set_i[2] == set) ||
           (stage_valid_i[3] && stage_op_i[3] != OP_WALK && stage_set_i[3] == set);
  endfunction

  function automatic logic new_request(logic valid, op_e op, logic replay);
    return valid && op_is_request(op) && !replay;
  endfunction

  assign req_set = set_of(req_land.req.line, SLICE_BITS);

  // Park credit: every new request in T1-T4 may still need a replay entry. A landed request
  // takes neither a replay credit nor a read slot before it issues, and it is checked here
  // like one that arrives straight, so the landing needs no credit of its own.
  assign new_inflight = InflightW'(new_request(stage_valid_i[0], stage_op_i[0], stage_replay_i[0])) +
                        InflightW'(new_request(stage_valid_i[1], stage_op_i[1], stage_replay_i[1])) +
                        InflightW'(new_request(stage_valid_i[2], stage_op_i[2], stage_replay_i[2])) +
                        InflightW'(new_request(stage_valid_i[3], stage_op_i[3], stage_replay_i[3]));
  assign credit_ok = (REPLAY_W + 2)'(replay_count_i) + (REPLAY_W + 2)'(new_inflight) <
                     (REPLAY_W + 2)'(REPLAYS);

  assign install_go = install_valid && !held(install_op.set);
  assign replay_go  = replay_valid_i && !held(replay_set_i);
  assign rcw_go     = rcw_valid && !held(rcw_op.set);
  assign maint_go   = maint_valid && !held(maint_land.step.set);
  assign new_go     = req_valid && init_done_i && credit_ok && !held_request(req_set);

  // A walk step on schedule takes only a slot that no new request can use, and only while
  // no other walk step is in T1 or T2 and the one in T4 does not write. Its T1 read then
  // never meets a walk step's set write, and a request that arrives behind it finds T1 free
  // in the next cycle. Steps on schedule are thus at least three cycles apart, which keeps
  // a pass of 1,024 steps inside its schedule.
  assign walk_room = !(stage_valid_i[0] && (stage_op_i[0] == OP_WALK)) &&
                     !(stage_valid_i[1] && (stage_op_i[1] == OP_WALK)) && !walk_write_i;
  assign maint_first = maint_go && ((maint_land.step.op != OP_WALK) || maint_urgent);

  assign install_take = free_i && install_go;
  assign issue_replay = free_i && !install_go && replay_go;
  assign rcw_take     = free_i && !install_go && !replay_go && rcw_go;
  assign req_take     = free_i && !install_go && !replay_go && !rcw_go && !maint_first && new_go;
  assign maint_take   = free_i && !install_go && !replay_go && !rcw_go && maint_go &&
                        (maint_first || (!new_go && walk_room));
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
      issue_op.entry    = replay_entry_i;
      issue_op.req.line = replay_line_i;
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
      if (!req_land.req.write) issue_op.req.slot = read_slot_i;
    end
  end

  // The set hold is left out, so that the pipe can use this early. A walk step that waits a
  // cycle for a held request costs that cycle only.
  assign req_waiting_o  = req_valid && init_done_i && credit_ok;
  assign issue_valid_o  = issue_valid;
  assign issue_op_o     = issue_op;
  assign issue_replay_o = issue_replay;
  assign store_o        = req_take;
  assign store_read_o   = req_take && !req_land.req.write;
  assign store_fields_o = req_land.fields;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(one_issue_a,
              $onehot0({install_take, issue_replay, rcw_take, maint_take, req_take}))
  `SLC_ASSERT(request_port_in_range_a, req_valid_i |-> 32'(req_fields_i.port) < NUM_PORTS)
  `SLC_ASSERT(no_request_before_init_a, !init_done_i |-> !req_take)
  `SLC_ASSERT(walk_on_schedule_idle_a,
              maint_take && (maint_land.step.op == OP_WALK) && !maint_urgent |-> !new_go)
  `SLC_ASSERT(walk_on_schedule_room_a,
              maint_take && (maint_land.step.op == OP_WALK) && !maint_urgent |-> walk_room)
  `SLC_COVER(req_landed_issue_c, req_landed && req_take)
  `SLC_COVER(install_landed_issue_c, install_landed && install_take)
  `SLC_COVER(rcw_landed_issue_c, rcw_landed && rcw_take)
  `SLC_COVER(maint_landed_issue_c, maint_landed && maint_take)
  `SLC_COVER(walk_landed_urgent_c, maint_landed && maint_take && maint_urgent_q)
  `SLC_COVER(walk_waits_for_room_c, maint_go && (maint_land.step.op == OP_WALK) && !maint_urgent &&
                                    !new_go && free_i && !walk_room)
  `SLC_COVER(walk_landed_urgent_alone_c, maint_landed && !maint_valid_i && maint_i.urgent &&
                                         (maint_land.step.op == OP_WALK) && !maint_urgent)
  // verilog_format: on

endmodule
