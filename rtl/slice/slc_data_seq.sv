// Data op queue and beat sequencer of one slice, from the commit to the S1 stage flops.
module slc_data_seq
  import slc_pkg::*;
  import slc_data_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4,
  parameter int unsigned OPQ_DEPTH = 4,
  parameter int unsigned WDB_LINES = WDB_SLOTS,
  parameter int unsigned RSP_DEPTH = 8,         // beats of a port response queue
  parameter int unsigned MERGE_SLOTS = 2        // merge landing entries
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // COMMITS
  input  commit_t                commit_i,
  input  data_launch_t           launch_i,        // read hit in T4, for the cycle before its commit
  input  logic                   read_ahead_i,    // a read was in T0 to T2 in the last cycle
  output logic                   launch_enable_o, // next value of the launch flag
  output logic                   data_ready_o,
  output logic                   alloc_o,         // the commit takes an op field entry
  output logic                   alloc_victim_o,
  input  logic [DATA_TAG_W-1:0]  alloc_tag_i,
  output logic                   free_o,          // an op is done without a beat in this cycle
  output logic [DATA_TAG_W-1:0]  free_tag_o,

  // FULL BEATS IN THE WRITE DATA BUFFER
  input  logic                   wdb_we_i,
  // verilator lint_off UNUSEDSIGNAL
  // A variant with fewer buffer lines leaves the top slot bits unused.
  input  logic [WDB_W-1:0]       wdb_slot_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                   wdb_beat_i,
  input  logic                   wdb_full_i,

  // RESPONSE QUEUE CREDITS AND MERGE LANDING ROOM
  input  logic [NUM_PORTS-1:0]   rsp_credit_i,
  input  logic                   rsp_hold_i,
  input  logic                   merge_pop_i,     // a merge beat leaves the landing
  input  logic                   merge_idle_i,    // the merge landing is empty

  // INSTALL BEATS FROM THE MSHR LINE BUFFER
  output logic                   inst_rd_valid_o,
  input  logic                   inst_rd_ready_i,
  output logic [MSHR_W-1:0]      inst_rd_mshr_o,
  output logic                   inst_rd_beat_o,
  input  logic                   inst_rd_data_valid_i,
  output logic [DATA_BANK_W-1:0] inst_bank_o,
  output logic [DATA_ROW_W-1:0]  inst_row_o,

  // BANK READS AND WRITES
  output logic                   read_o,          // S0 decision, to the flight register
  output logic [DATA_BANK_W-1:0] read_bank_o,
  output logic [DATA_ROW_W-1:0]  read_row_o,
  input  logic                   m_valid_i,       // beat in the merge stage
  input  logic [DATA_BANK_W-1:0] m_bank_i,
  input  logic [DATA_ROW_W-1:0]  m_row_i,
  input  logic                   w_valid_i,       // beat in the write stage
  input  logic [DATA_BANK_W-1:0] w_bank_i,
  input  logic [DATA_ROW_W-1:0]  w_row_i,

  // STAGES
  output logic                   wdb_re_o,
  output logic [WDB_W-1:0]       wdb_rslot_o,
  output logic                   wdb_rbeat_o,
  output logic                   info_re_o,
  output logic [DATA_TAG_W-1:0]  info_rtag_o,
  output logic                   s1_valid_o,
  output logic                   s1_read_o,       // hit read beat for the response queue
  output logic                   s1_wb_o,         // victim or write-around beat for slc_wb
  output logic                   s1_merge_o,      // merge beat for the landing
  output logic                   s1_victim_o,
  output stage_t                 s1_o,
  output logic                   busy_o           // an op or a beat ahead of S1
);

  `include "slc_assert.svh"

  localparam int unsigned WdbLineW = (WDB_LINES > 1) ? $clog2(WDB_LINES) : 1;
  localparam int unsigned OpqCountW = $clog2(OPQ_DEPTH + 1);
  localparam int unsigned CreditW = $clog2(RSP_DEPTH + 1);
  localparam int unsigned MergeCountW = $clog2(MERGE_SLOTS + 1);
  localparam int unsigned RcwHoldMax = 7;  // cycles a rewrite waits at most for reads to launch
  localparam int unsigned RcwHoldW = $clog2(RcwHoldMax + 1);

  // SEQUENCER STATE
  logic       victim_done_q;  // victim beats of the head op have issued
  logic       step_q;         // second beat of the current phase
  logic [1:0] inst_sent_q;    // install beats requested from the MSHR
  logic [1:0] inst_got_q;     // install beats written

  // OP QUEUE
  logic [OpqCountW-1:0] opq_count;
  logic [OpqCountW-1:0] opq_count_next;
  data_op_t             queued;
  data_op_t             incoming;
  logic                 incoming_valid;
  logic                 opq_push;
  logic                 opq_pop;
  data_op_t             front;
  logic                 front_valid;
  data_op_t             second;
  logic                 front_room;
  logic                 second_room;
  logic                 skip_now;
  logic                 use_second;
  logic                 alt_q;       // the second op is being worked on ahead of the first
  logic                 rcw_alone;   // only a rewrite is queued, not started
  logic                 pass;        // a launched read goes ahead of the rewrite queued alone
  logic                 a_launch_q;  // the beat in A was launched and meets its commit now
  logic                 launch_keep;
  data_op_t             head;
  logic                 head_valid;
  logic                 op_done;
  logic                 uop_go;
  logic                 data_ready_q;

  always_comb begin
    incoming     = decode_commit(commit_i);
    incoming.tag = alloc_tag_i;
  end

  assign incoming_valid = (incoming.kind != DOP_NONE) || incoming.victim;
  assign alloc_o        = incoming_valid;
  assign alloc_victim_o = incoming.victim;

  // A commit arriving on an empty queue is worked on in the same cycle, and is only
  // stored when it needs more than that cycle.
  assign front       = (opq_count != '0) ? queued : incoming;
  assign front_valid = (opq_count != '0) || incoming_valid;

  // RESPONSE CREDITS
  // A hit beat takes a credit of its port at S0, or when its commit keeps a launched beat,
  // and the response queue returns one from a flop when the entry is free again.
  logic [NUM_PORTS-1:0][CreditW-1:0] credit_q;
  logic [NUM_PORTS-1:0][CreditW-1:0] credit_d;
  logic [NUM_PORTS-1:0]              room_q;     // at least one credit
  logic [NUM_PORTS-1:0]              room_d;
  logic                              hold_q;     // the response queues ask for a free slot
  logic                              reserve;
  logic [PORT_W-1:0]                 reserve_port;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      credit_d[port] = credit_q[port] + CreditW'(rsp_credit_i[port]) -
                       CreditW'(reserve && (reserve_port == PORT_W'(port)));
      room_d[port]   = (credit_d[port] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      room_q   <= '0;
      hold_q   <= 1'b0;
    end else begin
      credit_q <= credit_d;
      room_q   <= room_d;
      hold_q   <= rsp_hold_i;
    end
  end

  // A hit read waiting for room in its port queue lets a hit read for another port pass.
  // Two reads can swap without changing what either returns.
  always_comb begin
    front_room  = 1'b0;
    second_room = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (front.port == PORT_W'(port)) front_room = room_q[port];
      if (second.port == PORT_W'(port)) second_room = room_q[port];
    end
  end

  assign skip_now   = !alt_q && (opq_count >= OpqCountW'(2)) && !step_q && !hold_q &&
                      (front.kind == DOP_READ) && !front.victim && !front_room &&
                      (second.kind == DOP_READ) && !second.victim && second_room;
  // A launched read may pass a rewrite or scrub that waits alone in the queue, unstarted.
  // The read's commit is then the head, so that it takes the fields, entry and credit of
  // the launched beat, and is queued behind the rewrite if a second beat remains.
  assign rcw_alone = (opq_count == OpqCountW'(1)) && (queued.kind == DOP_RCW) && !step_q &&
                     !alt_q;
  assign pass      = a_launch_q && rcw_alone;

  assign use_second = alt_q || skip_now;
  assign head       = use_second ? second : (pass ? incoming : front);
  assign head_valid = use_second || front_valid;
  assign opq_push   = incoming_valid && !(((opq_count == '0) || pass) && op_done);
  assign opq_pop    = (opq_count != '0) && op_done && !pass;

  assign opq_count_next = opq_count + OpqCountW'(opq_push) - OpqCountW'(opq_pop);

  // The tag pipeline commits on this flag, so it must not depend on this cycle's commit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alt_q        <= 1'b0;
      data_ready_q <= 1'b0;
    end else begin
      data_ready_q <= (opq_count_next < OpqCountW'(OPQ_DEPTH - 1));
      if (op_done) begin
        alt_q <= 1'b0;
      end else if ((use_second && uop_go) || (pass && launch_keep)) begin
        alt_q <= 1'b1;
      end
    end
  end

  assign data_ready_o = data_ready_q;

  slc_data_opq #(
    .T     (data_op_t),
    .DEPTH (OPQ_DEPTH)
  ) u_opq (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (opq_push),
    .push_data_i  (incoming),
    .pop_i        (opq_pop),
    .pop_second_i (use_second),
    .count_o      (opq_count),
    .first_o      (queued),
    .second_o     (second)
  );

  // REWRITE HOLD
  // A rewrite or scrub that waits alone does not start while a read may launch in the next
  // cycles, so that the read can pass it. read_ahead_i is registered once more, so that it
  // is high from two cycles before such a read is in T4 until that cycle. A count of the
  // cycles the rewrite has waited unstarted ends the hold, so reads never starve it.
  logic                ahead_q;
  logic [RcwHoldW-1:0] rcw_wait_q;
  logic                rcw_front;    // the oldest op is a rewrite that has not started
  logic                rcw_hold;
  logic                rcw_hold_long;  // the hold also covers the next cycle

  assign rcw_front     = front_valid && (front.kind == DOP_RCW) && (!step_q || alt_q);
  assign rcw_hold      = ahead_q && (rcw_wait_q != RcwHoldW'(RcwHoldMax)) &&
                         (opq_count <= OpqCountW'(1));
  assign rcw_hold_long = ahead_q && (rcw_wait_q < RcwHoldW'(RcwHoldMax - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q    <= 1'b0;
      rcw_wait_q <= '0;
    end else begin
      ahead_q <= read_ahead_i;
      if (!rcw_front) begin
        rcw_wait_q <= '0;
      end else if (rcw_wait_q != RcwHoldW'(RcwHoldMax)) begin
        rcw_wait_q <= rcw_wait_q + 1'b1;
      end
    end
  end

  // MERGE LANDING ROOM
  logic [MergeCountW-1:0] merge_room_count_q;
  logic [MergeCountW-1:0] merge_room_count_d;
  logic                   merge_room_q;
  logic                   merge_take;

  assign merge_room_count_d = merge_room_count_q + MergeCountW'(merge_pop_i) -
                              MergeCountW'(merge_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_room_count_q <= MergeCountW'(MERGE_SLOTS);
      merge_room_q       <= 1'b1;
    end else begin
      merge_room_count_q <= merge_room_count_d;
      merge_room_q       <= (merge_room_count_d != '0);
    end
  end

  // PIPELINE STATE
  // S0 picks a beat and registers its access in the flight register F, which sends it to
  // the group registers. A is the macro access, G loads the group read register, D selects
  // and decodes into the central select register, S1 drives the outputs and merges the
  // bytes of a write, M holds the merged beat, and W hands it to the array, which writes
  // it in the cycle after. Nothing past S0 stalls.
  logic   f_valid_q;
  stage_t f_q;
  logic   a_valid_q;
  stage_t a_q;
  logic   g_valid_q;
  stage_t g_q;
  logic   d_valid_q;
  stage_t d_q;
  logic   s1_valid_q;
  logic   s1_read_q;
  logic   s1_wb_q;
  logic   s1_merge_q;
  logic   s1_victim_q;
  stage_t s1_q;
  stage_t s0_stage;
  stage_t launch_stage;
  logic   a_beat_valid;
  stage_t a_beat;
  logic   f_writes;
  logic   a_writes;
  logic   g_writes;
  logic   d_writes;
  logic   s1_writes;
  logic   f_stores;      // read-modify-write or full write in the stage
  logic   a_stores;
  logic   g_stores;
  logic   d_stores;
  logic   s1_stores;
  logic   beat_go;       // S0 issues a beat
  logic   launch_take;
  logic   launch_enable_d;
  logic   launch_enable_q;
  logic   data_op_q;     // the commit of the last cycle had data work other than a rewrite
  logic   launch_rcw;    // the only data work is a rewrite that waits for a launch
  logic   launch_quiet;
  logic   launch_quiet_ue;
  stage_t launch_kept;

  // UOP SELECTION
  logic                   in_victim;
  logic                   both_beats;
  logic                   main_beat;
  logic                   main_last;
  logic                   null_step;
  uop_e                   uop;
  logic                   uop_beat;
  logic                   uop_valid;
  logic                   uop_bank_read;
  logic                   uop_wdb_read;
  logic                   uop_blank;
  logic                   uop_last_beat;
  logic                   uop_done;
  logic [DATA_BANK_W-1:0] head_bank;
  logic                   bank_free;
  logic                   port_room;
  logic [WDB_LINES-1:0][BEATS-1:0] wdb_full_q;

  assign in_victim  = head.victim && !victim_done_q;
  assign both_beats = &head.beat_mask;
  assign head_bank  = head.set[DATA_BANK_W-1:0];

  always_comb begin
    main_beat = step_q;
    main_last = step_q;
    null_step = 1'b0;
    unique case (head.kind)
      DOP_READ: begin
        main_beat = both_beats ? (head.crit_beat ^ step_q) : head.beat_mask[1];
        main_last = step_q || !both_beats;
        null_step = (head.beat_mask == '0);
      end
      DOP_WRITE, DOP_MERGE: begin
        main_beat = both_beats ? step_q : head.beat_mask[1];
        main_last = step_q || !both_beats;
        null_step = (head.beat_mask == '0);
      end
      DOP_RELEASE: begin
        main_last = 1'b1;
        null_step = 1'b1;
      end
      default: ;
    endcase
  end

  always_comb begin
    uop           = UOP_READ;
    uop_beat      = main_beat;
    uop_valid     = 1'b0;
    uop_bank_read = 1'b0;
    uop_wdb_read  = 1'b0;
    uop_blank     = 1'b0;
    uop_last_beat = main_last;
    uop_done      = main_last;
    if (in_victim) begin
      uop           = UOP_VICTIM;
      uop_beat      = step_q;
      uop_valid     = 1'b1;
      uop_bank_read = 1'b1;
      uop_last_beat = step_q;
      uop_done      = step_q && (head.kind == DOP_NONE);
    end else if (null_step) begin
      // The line is freed from S1 so that it follows the reads of earlier ops.
      uop       = UOP_FREE;
      uop_valid = head.frees_wdb;
    end else begin
      unique case (head.kind)
        DOP_READ: begin
          uop           = UOP_READ;
          uop_valid     = 1'b1;
          uop_bank_read = 1'b1;
        end
        DOP_WRITE: begin
          uop           = wdb_full_q[WdbLineW'(head.wdb_slot)][main_beat] ? UOP_WRITE : UOP_RMW;
          uop_valid     = 1'b1;
          uop_bank_read = (uop == UOP_RMW);
          uop_wdb_read  = 1'b1;
        end
        DOP_MERGE: begin
          uop          = UOP_MERGE;
          uop_valid    = 1'b1;
          uop_wdb_read = 1'b1;
        end
        DOP_AROUND: begin
          uop          = UOP_AROUND;
          uop_valid    = 1'b1;
          uop_blank    = !head.beat_mask[step_q];
          uop_wdb_read = head.beat_mask[step_q];
        end
        DOP_RCW: begin
          uop           = UOP_RCW;
          uop_valid     = 1'b1;
          uop_bank_read = 1'b1;
        end
        default: uop_done = 1'b0;
      endcase
    end
  end

  // Full-beat flags pick a plain write over a read-modify-write before the data is read.
  always_ff @(posedge clk_i) begin
    if (wdb_we_i) wdb_full_q[WdbLineW'(wdb_slot_i)][wdb_beat_i] <= wdb_full_i;
  end

  // BANK HAZARDS
  // A read issued now reaches its macro two cycles later. It waits for a write to its row
  // that is still in F, A, G, D or S1, because that write reaches the macros after it. A
  // write in M loads the group registers in the same cycle as the read in F, so the read
  // also stays off the bank of M. Nothing stalls, so no read is ever repeated.
  localparam int unsigned TargetW = SET_W + WAY_W + BEAT_IDX_W;

  logic [TargetW-1:0] head_target;
  logic [TargetW-1:0] f_target;
  logic [TargetW-1:0] a_target;
  logic [TargetW-1:0] g_target;
  logic [TargetW-1:0] d_target;
  logic [TargetW-1:0] s1_target;

  assign f_writes  = f_valid_q && (f_q.uop inside {UOP_RMW, UOP_WRITE, UOP_RCW});
  assign a_writes  = a_valid_q && (a_q.uop inside {UOP_RMW, UOP_WRITE, UOP_RCW});
  assign g_writes  = g_valid_q && (g_q.uop inside {UOP_RMW, UOP_WRITE, UOP_RCW});
  assign d_writes  = d_valid_q && (d_q.uop inside {UOP_RMW, UOP_WRITE, UOP_RCW});
  assign s1_writes = s1_valid_q && (s1_q.uop inside {UOP_RMW, UOP_WRITE, UOP_RCW});

  assign f_stores  = f_valid_q && (f_q.uop inside {UOP_RMW, UOP_WRITE});
  assign a_stores  = a_valid_q && (a_q.uop inside {UOP_RMW, UOP_WRITE});
  assign g_stores  = g_valid_q && (g_q.uop inside {UOP_RMW, UOP_WRITE});
  assign d_stores  = d_valid_q && (d_q.uop inside {UOP_RMW, UOP_WRITE});
  assign s1_stores = s1_valid_q && (s1_q.uop inside {UOP_RMW, UOP_WRITE});

  assign head_target = {head.set, head.way, uop_beat};
  assign f_target    = {f_q.set, f_q.way, f_q.beat};
  assign a_target    = {a_q.set, a_q.way, a_q.beat};
  assign g_target    = {g_q.set, g_q.way, g_q.beat};
  assign d_target    = {d_q.set, d_q.way, d_q.beat};
  assign s1_target   = {s1_q.set, s1_q.way, s1_q.beat};

  assign bank_free = !(m_valid_i && (m_bank_i == head_bank)) &&
                     !(f_writes && (f_target == head_target)) &&
                     !(a_writes && (a_target == head_target)) &&
                     !(g_writes && (g_target == head_target)) &&
                     !(d_writes && (d_target == head_target)) &&
                     !(s1_writes && (s1_target == head_target));

  assign port_room = use_second ? second_room : front_room;

  // T4 LAUNCH
  // The flag for the next cycle needs S0 to issue nothing now, so that F is empty, with the
  // queue empty and no commit arriving, or with only a rewrite that the hold keeps back now
  // and in the launch cycle. It also needs no buffer write between F and S1 and nothing in
  // M and no install beat, so that no older write meets the launched read at the group
  // registers or reaches its row after it, a credit in every port queue and no request for
  // a free slot. The write of a rewrite beat reaches the group registers a cycle after the
  // launch at the earliest, and the launched read only loses the error report of its row.
  assign launch_rcw = rcw_hold_long && ((rcw_alone && !incoming_valid) ||
                                        ((opq_count == '0) && (incoming.kind == DOP_RCW)));

  assign launch_enable_d = (((opq_count == '0) && !incoming_valid) || launch_rcw) &&
                           !f_stores && !a_stores && !g_stores && !d_stores && !s1_stores &&
                           !m_valid_i && !inst_rd_data_valid_i && (&room_d) && !hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_enable_q <= 1'b0;
      data_op_q       <= 1'b0;
    end else begin
      launch_enable_q <= launch_enable_d;
      data_op_q       <= incoming_valid && (incoming.kind != DOP_RCW);
    end
  end

  assign launch_enable_o = launch_enable_d;
  assign launch_take     = launch_enable_q && launch_i.valid;

  // The beat is kept if the commit of the next cycle is that read hit with that beat first,
  // and nothing but a rewrite that it passes is queued. A commit with data work in the
  // launch cycle itself drops it, because that op is older.
  always_comb begin
    launch_keep = a_launch_q && !data_op_q && ((opq_count == '0) || pass) &&
                  (incoming.kind == DOP_READ) && (incoming.set == a_q.set) &&
                  (incoming.way == a_q.way) && (incoming.crit_beat == a_q.beat) &&
                  incoming.beat_mask[a_q.beat];
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (incoming.port == PORT_W'(port) && !room_q[port]) launch_keep = 1'b0;
    end
  end

  always_comb begin
    uop_go = head_valid && (head.kind != DOP_INSTALL || in_victim) && !launch_keep && !pass;
    if (uop_valid) begin
      if (uop_bank_read && !bank_free) uop_go = 1'b0;
      if (uop == UOP_RCW && !step_q && rcw_hold) uop_go = 1'b0;
      if (uop == UOP_READ && (!port_room || hold_q)) uop_go = 1'b0;
      if (uop == UOP_MERGE && !merge_room_q) uop_go = 1'b0;
    end
  end

  assign beat_go    = uop_go && uop_valid;
  assign merge_take = beat_go && (uop == UOP_MERGE);

  assign read_o      = uop_go && uop_bank_read;
  assign read_bank_o = head_bank;
  assign read_row_o  = {head.set[SET_W-1:DATA_BANK_W], head.way, uop_beat};

  assign reserve      = (beat_go && (uop == UOP_READ)) || launch_keep;
  assign reserve_port = head.port;

  // INSTALL
  // The line buffer is read from the cycle after the install commit, when the MSHR has
  // registered the close, and only with no beat between F and M and no merge still
  // landed for the MSHRs. The request leaves a flop.
  logic       inst_done;
  logic       inst_head;
  logic       inst_rd_valid_q;
  logic [1:0] inst_sent_d;

  assign inst_head   = front_valid && (front.kind == DOP_INSTALL) && !front.victim;
  assign inst_sent_d = inst_sent_q + 2'(inst_rd_valid_q && inst_rd_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_rd_valid_q <= 1'b0;
    end else begin
      inst_rd_valid_q <= inst_head && !op_done && (inst_sent_d < 2'd2) &&
                         ((inst_sent_d != '0) ||
                          (!f_valid_q && !a_valid_q && !g_valid_q && !d_valid_q && !s1_valid_q &&
                           !m_valid_i && merge_idle_i));
    end
  end

  assign inst_rd_valid_o = inst_rd_valid_q;
  assign inst_rd_mshr_o  = queued.mshr;
  assign inst_rd_beat_o  = inst_sent_q[0];
  assign inst_done       = inst_rd_data_valid_i && (inst_got_q == 2'd1);
  assign inst_bank_o     = queued.set[DATA_BANK_W-1:0];
  assign inst_row_o      = {queued.set[SET_W-1:DATA_BANK_W], queued.way, inst_got_q[0]};

  // OP COMPLETION
  always_comb begin
    if (head.kind == DOP_INSTALL && !in_victim) begin
      op_done = head_valid && inst_done;
    end else begin
      op_done = (uop_go || launch_keep) && uop_done;
    end
  end

  assign free_o     = op_done && !(beat_go || launch_keep);
  assign free_tag_o = head.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_done_q <= 1'b0;
      step_q        <= 1'b0;
      inst_sent_q   <= '0;
      inst_got_q    <= '0;
    end else if (op_done) begin
      victim_done_q <= 1'b0;
      step_q        <= 1'b0;
      inst_sent_q   <= '0;
      inst_got_q    <= '0;
    end else begin
      if (uop_go || launch_keep) begin
        if (in_victim && step_q) begin
          victim_done_q <= 1'b1;
          step_q        <= 1'b0;
        end else begin
          step_q <= 1'b1;
        end
      end
      inst_sent_q <= inst_sent_d;
      if (inst_rd_data_valid_i) inst_got_q <= inst_got_q + 1'b1;
    end
  end

  // STAGE RECORD
  always_comb begin
    s0_stage            = '0;
    s0_stage.uop        = uop;
    s0_stage.beat       = uop_beat;
    s0_stage.last       = uop_last_beat;
    s0_stage.blank      = uop_blank;
    s0_stage.wdb_read   = uop_wdb_read;
    s0_stage.frees_line = uop_done && head.frees_wdb;
    s0_stage.op_last    = uop_done;
    s0_stage.port       = head.port;
    s0_stage.wdb_slot   = head.wdb_slot;
    s0_stage.mshr       = head.mshr;
    s0_stage.set        = head.set;
    s0_stage.way        = head.way;
    s0_stage.tag        = head.tag;
    s0_stage.scrub      = head.scrub;
    s0_stage.quiet      = use_second && (front.kind == DOP_RCW) && (front.set == head.set) &&
                          (front.way == head.way);
    s0_stage.quiet_ue   = s0_stage.quiet && front.scrub;
  end

  always_comb begin
    launch_stage      = '0;
    launch_stage.uop  = UOP_READ;
    launch_stage.beat = launch_i.beat;
    launch_stage.set  = launch_i.set;
    launch_stage.way  = launch_i.way;
  end

  // QUIET LAUNCHED READ
  // A launched read has read its row ahead of an older rewrite or scrub of it that is
  // queued, in G, D or S1, or already writing from M or W. The data and response code are
  // the same either way, so only its reports are left out in S1. A write from M or W, and
  // a scrub, leave every word of the row correct or poisoned.
  logic [TargetW-1:0]    launch_target;
  logic [DATA_ROW_W-1:0] launch_row;
  logic                  queued_match;
  logic                  g_match;
  logic                  d_match;
  logic                  s1_match;
  logic                  m_match;
  logic                  w_match;

  assign launch_target = {a_q.set, a_q.way, a_q.beat};
  assign launch_row    = {a_q.set[SET_W-1:DATA_BANK_W], a_q.way, a_q.beat};
  assign queued_match  = pass && (queued.set == a_q.set) && (queued.way == a_q.way);
  assign g_match       = g_valid_q && (g_q.uop == UOP_RCW) && (g_target == launch_target);
  assign d_match       = d_valid_q && (d_q.uop == UOP_RCW) && (d_target == launch_target);
  assign s1_match      = s1_valid_q && (s1_q.uop == UOP_RCW) && (s1_target == launch_target);
  assign m_match       = m_valid_i && (m_bank_i == a_q.set[DATA_BANK_W-1:0]) &&
                         (m_row_i == launch_row);
  assign w_match       = w_valid_i && (w_bank_i == a_q.set[DATA_BANK_W-1:0]) &&
                         (w_row_i == launch_row);

  assign launch_quiet    = queued_match || g_match || d_match || s1_match || m_match || w_match;
  assign launch_quiet_ue = (queued_match && queued.scrub) || (g_match && g_q.scrub) ||
                           (d_match && d_q.scrub) || (s1_match && s1_q.scrub) || m_match ||
                           w_match;

  always_comb begin
    launch_kept          = s0_stage;
    launch_kept.quiet    = launch_quiet;
    launch_kept.quiet_ue = launch_quiet_ue;
  end

  // STAGES F, A, G, D AND S1
  // A launched beat enters A straight from T4 and gets the fields of its op from S0 in the
  // cycle its commit arrives. A launch finds F empty.
  assign a_beat_valid = a_launch_q ? launch_keep : a_valid_q;
  assign a_beat       = a_launch_q ? launch_kept : a_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_valid_q  <= 1'b0;
      a_valid_q  <= 1'b0;
      a_launch_q <= 1'b0;
      g_valid_q  <= 1'b0;
      d_valid_q  <= 1'b0;
      s1_valid_q <= 1'b0;
      s1_read_q  <= 1'b0;
      s1_wb_q    <= 1'b0;
      s1_merge_q <= 1'b0;
      s1_victim_q <= 1'b0;
    end else begin
      f_valid_q  <= beat_go;
      a_valid_q  <= f_valid_q || launch_take;
      a_launch_q <= launch_take;
      g_valid_q  <= a_beat_valid;
      d_valid_q  <= g_valid_q;
      s1_valid_q <= d_valid_q;
      s1_read_q  <= d_valid_q && (d_q.uop == UOP_READ);
      s1_wb_q    <= d_valid_q && (d_q.uop inside {UOP_VICTIM, UOP_AROUND});
      s1_merge_q <= d_valid_q && (d_q.uop == UOP_MERGE);
      s1_victim_q <= d_valid_q && (d_q.uop == UOP_VICTIM);
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_go) f_q <= s0_stage;
    if (f_valid_q) begin
      a_q <= f_q;
    end else if (launch_take) begin
      a_q <= launch_stage;
    end
    if (a_beat_valid) g_q <= a_beat;
    if (g_valid_q) d_q <= g_q;
    if (d_valid_q) s1_q <= d_q;
  end

  // The op fields are read in G and the write data buffer in D, both for S1.
  assign info_re_o   = g_valid_q;
  assign info_rtag_o = g_q.tag;
  assign wdb_re_o    = d_valid_q && d_q.wdb_read;
  assign wdb_rslot_o = d_q.wdb_slot;
  assign wdb_rbeat_o = d_q.beat;
  assign s1_valid_o  = s1_valid_q;
  assign s1_read_o   = s1_read_q;
  assign s1_wb_o     = s1_wb_q;
  assign s1_merge_o  = s1_merge_q;
  assign s1_victim_o = s1_victim_q;
  assign s1_o        = s1_q;
  assign busy_o      = head_valid || f_valid_q || a_valid_q || g_valid_q || d_valid_q ||
                       inst_rd_valid_q;

  // ASSERTIONS
  logic [TargetW-1:0] read_target;

  assign read_target = {
    read_row_o[DATA_ROW_W-1-:SET_W-DATA_BANK_W], read_bank_o, read_row_o[WAY_W+BEAT_IDX_W-1:0]
  };

  // verilog_format: off
  `SLC_ASSERT(inst_data_expected_a,
              inst_rd_data_valid_i |-> head_valid && (head.kind == DOP_INSTALL) &&
                                       (inst_got_q < inst_sent_q))
  `SLC_ASSERT(inst_write_alone_a,
              inst_rd_data_valid_i |-> !f_valid_q && !a_valid_q && !g_valid_q && !d_valid_q &&
                                       !s1_valid_q && !m_valid_i)
  // The room is that of the op that takes the credit. A launched read can pass a queued
  // rewrite, whose port field is stale and can name a port that the variant lacks.
  `SLC_ASSERT(read_has_room_a,
              reserve |-> ((room_q & (NUM_PORTS'(1) << reserve_port)) != '0) &&
                          (launch_keep || !hold_q))
  `SLC_ASSERT(merge_has_room_a, merge_take |-> merge_room_count_q != '0)
  `SLC_ASSERT(read_after_write_a,
              read_o |-> !(f_writes && (f_target == read_target)) &&
                         !(a_writes && (a_target == read_target)) &&
                         !(g_writes && (g_target == read_target)) &&
                         !(d_writes && (d_target == read_target)) &&
                         !(s1_writes && (s1_target == read_target)))
  `SLC_ASSERT(read_bank_free_a, read_o |-> !(m_valid_i && (m_bank_i == read_bank_o)))
  `SLC_ASSERT(launch_alone_a, launch_take |-> !f_valid_q && ((opq_count == '0) || rcw_alone))
  `SLC_ASSERT(launch_no_write_a, launch_take |-> !a_stores && !g_stores && !d_stores &&
                                                 !s1_stores && !w_valid_i)
  `SLC_ASSERT(launch_queue_empty_a, launch_keep |-> (opq_count == '0) || pass)
  `SLC_ASSERT(launch_first_beat_a,
              launch_keep |-> (uop == UOP_READ) && (uop_beat == a_q.beat) && !step_q && !use_second)
  `SLC_ASSERT(one_reservation_a, launch_keep |-> !beat_go)
  `SLC_ASSERT(pass_keeps_rcw_a, pass |-> !beat_go && !opq_pop)
  `SLC_ASSERT(pass_second_beat_a, pass && launch_keep && !op_done |=> alt_q && (queued.kind == DOP_RCW))
  `SLC_ASSERT(rcw_held_a, rcw_hold && (uop == UOP_RCW) && !step_q |-> !beat_go)
  `SLC_ASSERT(rcw_hold_bound_a, rcw_wait_q == RcwHoldW'(RcwHoldMax) |-> !rcw_hold)
  `SLC_ASSERT(pass_reads_only_a,
              use_second |-> (front.kind inside {DOP_READ, DOP_RCW}) && (second.kind == DOP_READ))
  `SLC_COVER(pass_two_beats_c, pass && launch_keep && !op_done)
  `SLC_COVER(rcw_hold_ended_c, ahead_q && rcw_front && (rcw_wait_q == RcwHoldW'(RcwHoldMax)))
  `SLC_ASSERT(read_mask_set_a, head_valid && (head.kind == DOP_READ) |-> head.beat_mask != '0)
  `SLC_ASSERT(inst_not_beside_merge_a, inst_rd_valid_q |-> merge_idle_i)
  // verilog_format: on
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_assert
    // verilog_format: off
    `SLC_ASSERT(credit_in_range_a, 32'(credit_q[port]) + 32'(rsp_credit_i[port]) <= RSP_DEPTH)
    // verilog_format: on
  end

endmodule
