// slc_maint and slc_wb against a behavioural tag pipeline and MSHR set: walker schedule and flushes.
module tb_maint;
  import slc_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned PassCycles = 4096;
  localparam int unsigned Schedule = PassCycles - 256;  // the linear schedule ends this early
  localparam int unsigned MaxDepth = 8;  // stages after T0 the model pipeline can have
  localparam int unsigned PopulatedSets = 96;

  // Kinds of op in the model pipeline
  typedef enum int {
    K_NONE,
    K_MAINT,
    K_INSTALL,
    K_MISS,
    K_AROUND,
    K_HIT
  } kind_e;

  typedef struct {
    kind_e       kind;
    maint_op_t   maint;
    int          mshr;
    line_addr_t  line;
    int          set;
    int          part;
    int          victim_way;  // forced victim of a miss, -1 for any
    bit          keeper;      // flush step the kept write-back entry is for
    int          parked_id;   // replay of a parked op, -1 for a new one
    int unsigned wanted_at;   // a new op asked for a slot
    int unsigned issued_at;
  } bop_t;

  // Parked miss, in age order, waiting for a write-back entry (wb_need) or for an MSHR
  typedef struct {
    int          id;
    bop_t        op;
    bit          wb_need;
    bit          woken;
    bit          inflight;
    int unsigned parked_at;   // first park
  } parked_t;

  typedef struct {
    bit          valid;
    bit          dirty;
    int          part;
    line_addr_t  line;
  } tag_t;

  typedef struct {
    bit          valid;
    bit          installed;
    bit          marked;
    bit          sent;
    line_addr_t  line;
    int          set;
    int          way;
    int          part;
    int unsigned install_at;
    int unsigned retire_at;
    bit          install_dirty;
  } mshr_t;

  typedef struct {
    bit          valid;
    bit          acked;
    bit          sent;
    line_addr_t  line;
    int unsigned alloc_at;
    int unsigned ack_at;
    bit          selected;   // line chosen by the running flush's selector
    bit          by_flush;
  } wb_t;

  // DUT SIGNALS
  logic             clk;
  logic             rst_n;
  logic             maint_valid;
  logic             maint_ready;
  maint_op_t        maint;
  logic             init_done;
  commit_t          commit;
  walk_cfg_t        walk_cfg;
  logic             walk_late;
  flush_cmd_t       flush_cmd;
  flush_cmd_t       flush_sel;
  logic             flush_mark;
  logic             flush_done;
  logic             flush_busy;
  logic [MSHRS-1:0] mshr_marked;
  logic [WBS-1:0]   wb_busy;
  logic             flush_wait;
  logic             grant_flush;
  logic             maint_keeper;

  slc_maint dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .maint_valid_o (maint_valid),
    .maint_ready_i (maint_ready),
    .maint_o       (maint),
    .init_done_o   (init_done),
    .commit_i      (commit),
    .walk_cfg_i    (walk_cfg),
    .walk_late_o   (walk_late),
    .flush_i       (flush_cmd),
    .flush_sel_o   (flush_sel),
    .flush_mark_o  (flush_mark),
    .flush_done_o  (flush_done),
    .mshr_marked_i (mshr_marked),
    .wb_busy_i     (wb_busy),
    .flush_wait_o  (flush_wait),
    .flush_grant_i (grant_flush),
    .maint_keeper_o (maint_keeper)
  );

  // The bench follows the engine's own busy flag and checks the done toggle against it.
  assign flush_busy = dut.flush_busy_q;

  // WRITE-BACK UNIT
  // The bench plays the data queue, which writes both beats of every allocated entry, and the
  // memory, which answers each write-back after its latency.
  logic                wb_free_valid;
  logic [WB_W-1:0]     wb_free_index;
  logic [WBS-1:0]      wb_freed;
  logic                wr_valid;
  logic [WB_W-1:0]     wr_wb;
  logic                wr_beat;
  logic                wb_valid;
  wb_beat_t            wb_beat;
  logic                wb_ack_valid;
  wb_ack_t             wb_ack;
  logic                keep_replay_valid;
  logic [REPLAY_W-1:0] keep_replay_entry;
  logic                keep_end;
  logic [WBS-1:0]      wb_spare;
  logic                kept_valid;
  logic [WB_W-1:0]     kept_index;
  logic                kept_flush;
  logic [REPLAY_W-1:0] kept_entry;
  logic                grant_replay;

  // verilator lint_off PINCONNECTEMPTY
  slc_wb #(
    .SLICE_BITS(0)
  ) u_wb (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .lookup_line_i       ('0),
    .cam_o               (),
    .commit_i            (commit),
    .freed_o             (wb_freed),
    .wr_valid_i          (wr_valid),
    .wr_ready_o          (),
    .wr_wb_i             (wr_wb),
    .wr_beat_i           (wr_beat),
    .wr_i                ('{data: '0, strb: '1, poison: '0}),
    .rsp_valid_o         (),
    .rsp_ready_i         (1'b1),
    .rsp_o               (),
    .wb_valid_o          (wb_valid),
    .wb_ready_i          (1'b1),
    .wb_o                (wb_beat),
    .wb_ack_valid_i      (wb_ack_valid),
    .wb_ack_i            (wb_ack),
    .err_evt_o           (),
    .wb_busy_o           (wb_busy)
  );
  // verilator lint_on PINCONNECTEMPTY

  // FREE VECTOR AND KEPT ENTRY OF THE MODEL TAG PIPELINE
  // The MSHRs are the bench's own, so only the write-back side is used. The bench sends no
  // reads, so no forward holds a release.
  logic wb_take;

  assign wb_take = commit.valid && (commit.victim || commit.outcome == OUT_WR_AROUND);

  slc_tagpipe_alloc u_alloc (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .mshr_freed_i      ('0),
    .wb_freed_i        (wb_freed),
    .mshr_take_i       (1'b0),
    .mshr_take_index_i ('0),
    .wb_take_i         (wb_take),
    .wb_take_index_i   (commit.wb),
    .owner_commit_i    (keep_end),
    .mshr_merge_i      (1'b0),
    .mshr_merge_index_i('0),
    .wb_forward_i      (1'b0),
    .wb_forward_index_i('0),
    .mshr_free_valid_o (),
    .mshr_free_index_o (),
    .wb_free_valid_o   (wb_free_valid),
    .wb_free_index_o   (wb_free_index),
    .flush_wait_i      (flush_wait),
    .replay_wait_i     (keep_replay_valid),
    .replay_entry_i    (keep_replay_entry),
    .kept_valid_o      (kept_valid),
    .kept_index_o      (kept_index),
    .kept_flush_o      (kept_flush),
    .kept_entry_o      (kept_entry),
    .grant_flush_o     (grant_flush),
    .grant_replay_o    (grant_replay),
    .spare_o           (wb_spare)
  );

  // STATE
  tag_t        tags [SETS][WAYS];
  bit          pending [SETS][WAYS];  // fill-pending ways
  mshr_t       mshrs [MSHRS];
  wb_t         wbs [WBS];
  bop_t        pipe [MaxDepth + 1];    // pipe[1] is T1, pipe[depth] is T4
  int unsigned depth;                  // stages after T0, 4 unless a test asks for more
  bit          exempt [line_addr_t];   // allocated after the flush started
  int unsigned errors;
  int unsigned cycles;
  string       test_name;

  // stimulus knobs
  int unsigned traffic_pct;
  int unsigned stall_until;
  int unsigned init_refuse_pct;  // initialization steps refused
  int unsigned ack_min;
  int unsigned ack_max;
  bit          r1_mode;
  int unsigned r1_evictions;
  int unsigned r1_arounds;
  int unsigned late_installs;
  int unsigned flush_timeout;
  int unsigned hit_pct;            // traffic ops that hit
  int unsigned hit_wait_longest;   // cycles a hit waited for its slot
  bit          ready_patterns;     // ready on flush offers follows every 6-bit pattern

  // Ready patterns: the mask walks through every 6-bit value, one bit per flush offer, and the
  // bench records which values the ready of six consecutive flush offers actually took.
  localparam int unsigned PatternBits = 6;

  int unsigned ready_offer_count;
  bit [PatternBits-1:0] ready_history;
  int unsigned ready_run;           // consecutive cycles with a flush step on offer
  bit          ready_seen [2 ** PatternBits];

  function automatic bit ready_mask();
    int unsigned pattern;
    pattern = (ready_offer_count / PatternBits) % (2 ** PatternBits);
    return 1'(pattern >> (ready_offer_count % PatternBits));
  endfunction

  // bench requests for the next slot
  bit          install_want;
  int          install_mshr;
  bit          traffic_want;
  bit          traffic_replay;  // a replayed miss, which goes ahead of maintenance
  bop_t        traffic_op;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycles, what);
  endfunction

  // CLOCK AND WATCHDOG
  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(negedge clk) begin
    if (cycles > WatchdogCycles) begin
      $display("RESULT: FAIL watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // ADDRESSES
  function automatic line_addr_t make_line(int set, int tag);
    return line_addr_t'(tag) * line_addr_t'(SETS) + line_addr_t'(set);
  endfunction

  // FLUSH REFERENCE
  // Written from the flush selector and operation tables of the maintenance specification.
  function automatic bit selected(flush_cmd_t cmd, line_addr_t line, int way, int part);
    case (cmd.sel)
      SEL_PART:  return part == int'(cmd.part);
      SEL_RANGE: return line >= cmd.base && (line - cmd.base) < cmd.lines;
      SEL_WAY:   return cmd.ways[way];
      default:   return 1'b0;
    endcase
  endfunction

  function automatic bit line_matches(flush_cmd_t cmd, int set, int way);
    tag_t entry;
    entry = tags[set][way];
    if (!entry.valid || pending[set][way]) return 1'b0;
    if (!selected(cmd, entry.line, way, entry.part)) return 1'b0;
    return cmd.op != FLUSH_CLEAN || entry.dirty;
  endfunction

  // Write-back entry an op in T4 may take: the kept one for its owner, else the lowest free
  // one. The commit goes out in the next cycle, so both come from the keep reference and the
  // free vector as they stand in that cycle.
  bit [WBS-1:0] b_free;  // free vector of the commit cycle

  function automatic bit keep_owner(bop_t op);
    if (!k_kept || k_end_q) return 1'b0;
    if (k_flush) return op.kind == K_MAINT && op.keeper;
    return op.parked_id >= 0 && op.parked_id == k_entry;
  endfunction

  function automatic int free_wb(bop_t op);
    if (keep_owner(op)) return k_index;
    for (int entry = 0; entry < WBS; entry++) if (b_free[entry]) return entry;
    return -1;
  endfunction

  function automatic int free_mshr();
    for (int entry = 0; entry < MSHRS; entry++) if (!mshrs[entry].valid) return entry;
    return -1;
  endfunction

  // An allocation is written into the entry by two data beats, and the memory answers the
  // write-back no earlier than its latency after the allocation.
  int wr_queue[$];

  function automatic void alloc_wb(int entry, line_addr_t line, bit by_flush, int unsigned latency);
    if (wbs[entry].valid) fail($sformatf("write-back entry %0d allocated while in use", entry));
    wbs[entry].valid    = 1'b1;
    wbs[entry].acked    = 1'b0;
    wbs[entry].sent     = 1'b0;
    wbs[entry].line     = line;
    wbs[entry].alloc_at = cycles;
    wbs[entry].ack_at   = cycles + latency;
    wbs[entry].by_flush = by_flush;
    wbs[entry].selected = snap_busy && running_valid && is_selected_line(line);
    wr_queue.push_back(2 * entry);
    wr_queue.push_back(2 * entry + 1);
  endfunction

  // The running flush, as the bench issued it
  flush_cmd_t  running;
  bit          running_valid;
  int unsigned started_at;
  int unsigned last_step_commit;

  function automatic bit is_selected_line(line_addr_t line);
    // Way and partition are not known for a line on its way out, so only the range selector
    // and the bench's own record of selected lines count here.
    if (running.sel == SEL_RANGE) return selected(running, line, 0, 0);
    return selected_lines.exists(line);
  endfunction

  bit selected_lines [line_addr_t];   // selected lines present or pending at the flush start
  bit swept [SETS];                    // sets the running flush has stepped on

  // PARKED MISSES
  // A miss or write-around that finds no MSHR or write-back entry parks and replays oldest
  // first, one at a time, once woken: by a release no owner keeps, by an MSHR retiring, or by
  // the keep of an entry for it. The oldest parked op that waits for an entry is offered to
  // the write-back unit as the parked owner of the next release.
  localparam int unsigned ParkedMax = 16;

  parked_t     parked [$];
  int unsigned parked_longest;
  int unsigned parked_replays;

  function automatic int parked_slot(int id);
    foreach (parked[index]) if (parked[index].id == id) return index;
    return -1;
  endfunction

  function automatic void park(bop_t op, bit wb_need);
    int slot;
    if (op.parked_id >= 0) begin
      slot = parked_slot(op.parked_id);
      // A wake-up seen while it was in flight counts, as a park in the cycle of a release
      // or right after one is woken at once.
      parked[slot].wb_need  = wb_need;
      parked[slot].inflight = 1'b0;
      return;
    end
    for (int id = 0; id < ParkedMax; id++) begin
      if (parked_slot(id) < 0) begin
        op.parked_id = id;
        parked.push_back('{id: id, op: op, wb_need: wb_need, woken: 1'b0, inflight: 1'b0,
                         parked_at: cycles});
        return;
      end
    end
    fail($sformatf(
         "more parked ops than replay entries, %0d parked, op parked_id %0d kind %s",
         parked.size(),
         op.parked_id,
         op.kind.name()
         ));
  endfunction

  function automatic void unpark(bop_t op);
    int slot;
    if (op.parked_id < 0) return;
    slot = parked_slot(op.parked_id);
    if (cycles - parked[slot].parked_at > parked_longest) begin
      parked_longest = cycles - parked[slot].parked_at;
    end
    parked_replays++;
    parked.delete(slot);
  endfunction

  // DECISION AT T4
  function automatic commit_t decide(bop_t op);
    commit_t record;
    record       = '0;
    record.valid = 1'b1;
    record.set   = SET_W'(op.set);
    case (op.kind)
      K_MAINT: begin
        record.op = op.maint.op;
        case (op.maint.op)
          OP_INIT: record.outcome = OUT_INIT;
          OP_WALK: begin
            record.outcome = OUT_WALK;
            record.way     = op.maint.scrub_way;
            record.scrub   = op.maint.scrub && tags[op.set][op.maint.scrub_way].valid &&
                             !pending[op.set][op.maint.scrub_way];
            if (record.scrub) record.line = tags[op.set][op.maint.scrub_way].line;
          end
          default: record = decide_flush(op, record);
        endcase
      end
      K_INSTALL: begin
        mshr_t entry;
        entry                       = mshrs[op.mshr];
        record.op                   = OP_INSTALL;
        record.outcome              = OUT_INSTALL;
        record.mshr                 = MSHR_W'(op.mshr);
        record.line                 = entry.line;
        record.way                  = WAY_W'(entry.way);
        pending[entry.set][entry.way] = 1'b0;
        tags[entry.set][entry.way].dirty = entry.install_dirty;
        mshrs[op.mshr].installed    = 1'b1;
        mshrs[op.mshr].retire_at    = cycles + $urandom_range(3, 40);
        if (entry.marked && swept[entry.set]) late_installs++;
      end
      K_MISS: record = decide_miss(op, record);
      K_HIT: begin
        record.op      = OP_READ;
        record.outcome = OUT_RD_HIT;
        record.line    = op.line;
        if (op.issued_at > op.wanted_at + hit_wait_longest) begin
          hit_wait_longest = op.issued_at - op.wanted_at;
        end
      end
      K_AROUND: begin
        int entry;
        entry = free_wb(op);
        record.op = OP_WRITE;
        if (entry < 0) begin
          record.outcome = OUT_PARK;
          park(op, 1'b1);
        end else begin
          unpark(op);
          record.outcome   = OUT_WR_AROUND;
          record.line      = op.line;
          record.wb        = WB_W'(entry);
          record.beat_mask = 2'b11;
          alloc_wb(entry, op.line, 1'b0, r1_mode ? $urandom_range(2500, 3500) :
                                                   $urandom_range(ack_min, ack_max));
          if (wbs[entry].selected) r1_arounds++;
        end
      end
      default: record.valid = 1'b0;
    endcase
    return record;
  endfunction

  function automatic commit_t decide_flush(bop_t op, commit_t record);
    int        set;
    int        way;
    int        entry;
    bit        needs_wb;
    tag_t      line;
    set = op.set;
    way = -1;
    for (int index = WAYS - 1; index >= 0; index--)
    if (line_matches(running, set, index)) way = index;
    record.outcome = OUT_SKIP;
    swept[set] = 1'b1;
    if (way < 0) return record;
    line     = tags[set][way];
    needs_wb = line.dirty && running.op != FLUSH_INV;
    entry    = free_wb(op);
    if (needs_wb && entry < 0) begin
      record.again = 1'b1;
      return record;
    end
    record.way         = WAY_W'(way);
    record.line        = line.line;
    record.victim_line = line.line;
    if (needs_wb) begin
      record.victim = 1'b1;
      record.wb     = WB_W'(entry);
      alloc_wb(entry, line.line, 1'b1, $urandom_range(ack_min, ack_max));
    end
    if (running.op == FLUSH_CLEAN) begin
      record.outcome         = OUT_FLUSH_CLEAN;
      tags[set][way].dirty   = 1'b0;
    end else begin
      record.outcome         = OUT_FLUSH_INV;
      tags[set][way].valid   = 1'b0;
    end
    for (int index = 0; index < WAYS; index++)
    if (line_matches(running, set, index)) record.again = 1'b1;
    return record;
  endfunction

  function automatic commit_t decide_miss(bop_t op, commit_t record);
    int   way;
    int   mshr;
    int   entry;
    tag_t victim;
    record.op = OP_READ;
    mshr      = free_mshr();
    way       = op.victim_way;
    if (way < 0 || pending[op.set][way]) begin
      way = $urandom_range(0, WAYS - 1);
      if (pending[op.set][way]) way = -1;
    end
    if (mshr < 0 || way < 0) begin
      record.outcome = OUT_PARK;
      park(op, 1'b0);
      return record;
    end
    victim = tags[op.set][way];
    entry  = -1;
    if (victim.valid && victim.dirty) begin
      entry = free_wb(op);
      if (entry < 0) begin
        record.outcome = OUT_PARK;
        park(op, 1'b1);
        return record;
      end
      record.victim      = 1'b1;
      record.victim_line = victim.line;
      record.wb          = WB_W'(entry);
      alloc_wb(entry, victim.line, 1'b0, r1_mode ? $urandom_range(2500, 3500) : $urandom_range(
               ack_min, ack_max));
      if (wbs[entry].selected) r1_evictions++;
    end
    unpark(op);
    record.outcome  = OUT_RD_MISS;
    record.line     = op.line;
    record.way      = WAY_W'(way);
    record.part     = PART_W'(op.part);
    record.mshr     = MSHR_W'(mshr);
    tags[op.set][way] = '{valid: 1'b1, dirty: 1'b0, part: op.part, line: op.line};
    pending[op.set][way] = 1'b1;
    mshrs[mshr] = '{valid: 1'b1, installed: 1'b0, marked: 1'b0, sent: 1'b0, line: op.line, set: op.set,
                    way: way, part: op.part,
                    install_at: cycles + $urandom_range(20, r1_mode ? 1500 : 400),
                    retire_at: 0, install_dirty: 1'($urandom_range(0, 1))};
    if (running_valid && snap_busy) exempt[op.line] = 1'b1;
    return record;
  endfunction

  // SLOT ARBITRATION
  // Decided at the falling edge from settled values and held to the rising edge. Installs go
  // first, then replays, then maintenance, then new traffic, except that a walk step that is
  // not urgent only takes a slot no traffic wants. The maintenance input has a one-entry
  // landing, as in the tag pipeline: maint_ready is a flop that is high while the landing is
  // empty, and an offer taken that does not issue at once lands. A landed step keeps the rule
  // of its kind, except that a walk step on schedule turns urgent in the cycle after the walker
  // shows urgency on maint_o, with or without a step on offer.
  function automatic bit held(int set);
    for (int stage = 1; stage <= int'(depth); stage++) begin
      if (pipe[stage].kind != K_NONE && pipe[stage].set == set) return 1'b1;
    end
    return 1'b0;
  endfunction

  bit          install_go;
  bit          traffic_go;
  bit          replay_go;
  bit          snap_valid;
  maint_op_t   snap_maint;
  bit          snap_late;
  bit          snap_mark;
  bit          snap_busy;
  flush_cmd_t  snap_sel;
  bit          snap_init_done;
  bit          snap_wait;
  bit          snap_keeper;
  bit          parked_go;
  bit          offer_taken;     // handshake in this cycle
  bit          maint_go;        // a maintenance step issues at T0
  maint_op_t   go_maint;
  bit          go_keeper;
  bit          go_from_land;
  bit          land_valid;
  maint_op_t   land_maint;
  bit          land_keeper;
  bit          land_urgent;     // the walker showed urgency while the step waited

  always @(negedge clk) begin
    snap_valid     = maint_valid;
    snap_maint     = maint;
    snap_late      = walk_late;
    snap_mark      = flush_mark;
    snap_busy      = flush_busy;
    snap_sel       = flush_sel;
    snap_init_done = init_done;
    snap_wait      = flush_wait;
    snap_keeper    = maint_keeper;
    install_go     = rst_n && install_want && !held(mshrs[install_mshr].set);
    parked_go      = rst_n && !install_go && parked.size() > 0 && parked[0].woken &&
                     !parked[0].inflight && !held(parked[0].op.set);
    replay_go      = rst_n && !install_go && !parked_go && traffic_want && traffic_replay &&
                     !held(traffic_op.set);
    offer_taken    = rst_n && maint_valid && maint_ready;
    if (land_valid && offer_taken) fail("maintenance step taken while the landing is full");
    go_from_land   = land_valid;
    go_maint       = land_valid ? land_maint : maint;
    go_keeper      = land_valid ? land_keeper : maint_keeper;
    maint_go       = rst_n && (land_valid || offer_taken) && !install_go && !parked_go &&
                     !replay_go && !held(int'(go_maint.set)) &&
                     (go_maint.op != OP_WALK || go_maint.urgent || (land_valid && land_urgent) ||
                      !traffic_want);
    if (ready_patterns && maint_valid && maint.op == OP_FLUSH) ready_offer_count++;
    traffic_go     = rst_n && !install_go && !parked_go &&
                     (replay_go || (!maint_go && traffic_want && !held(traffic_op.set) &&
      init_done));
  end

  // Ready of the next cycle, from the landing as this cycle leaves it
  function automatic bit next_ready();
    bit ready;
    ready = !land_valid && cycles + 1 >= stall_until;
    if (!snap_init_done && $urandom_range(0, 99) < init_refuse_pct) ready = 1'b0;
    // The pattern applies while a flush step is on offer, which the next cycle then most
    // likely shows again.
    if (ready_patterns && snap_valid && snap_maint.op == OP_FLUSH) ready = ready && ready_mask();
    return ready;
  endfunction

  // MODEL PIPELINE AND RESOURCES
  task automatic model_step();
    commit_t          record;
    bop_t             issued;
    logic [MSHRS-1:0] marked_next;
    bit               owner;
    bit               wake;
    int               want_index;

    // data beats of earlier allocations, one a cycle
    wr_valid <= wr_queue.size() > 0;
    if (wr_queue.size() > 0) begin
      wr_wb   <= WB_W'(wr_queue[0] / 2);
      wr_beat <= 1'(wr_queue[0] % 2);
      void'(wr_queue.pop_front());
    end

    // memory side: a B response at the earliest a cycle after the last beat, one a cycle
    if (wb_valid && wb_beat.last) begin
      wbs[wb_beat.wb].sent = 1'b1;
      if (wbs[wb_beat.wb].ack_at <= cycles) wbs[wb_beat.wb].ack_at = cycles + 1;
    end
    wb_ack_valid <= 1'b0;
    for (int entry = 0; entry < WBS; entry++) begin
      if (wbs[entry].valid && wbs[entry].sent && !wbs[entry].acked &&
          wbs[entry].ack_at <= cycles) begin
        wbs[entry].acked = 1'b1;
        wbs[entry].ack_at = cycles;
        wb_ack_valid <= 1'b1;
        wb_ack <= '{wb: WB_W'(entry), resp: RESP_OKAY};
        break;
      end
    end
    for (int entry = 0; entry < WBS; entry++) begin
      if (!wb_freed[entry]) continue;
      if (!wbs[entry].valid || !wbs[entry].acked) begin
        fail($sformatf("write-back entry %0d released before its B response", entry));
      end
      wbs[entry].valid = 1'b0;
    end

    // MSHR marks from the bench's own view of the open entries, including an allocation
    // committed in the mark cycle
    if (snap_mark) begin
      for (int entry = 0; entry < MSHRS; entry++) begin
        if (mshrs[entry].valid && !mshrs[entry].installed && selected(
            snap_sel, mshrs[entry].line, mshrs[entry].way, mshrs[entry].part
          )) begin
          mshrs[entry].marked = 1'b1;
        end
      end
    end

    // wake-ups of parked ops: a release nobody keeps, an MSHR retiring, a keep for the op
    wake = wb_spare != '0;
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (mshrs[entry].valid && mshrs[entry].installed && mshrs[entry].retire_at <= cycles)
        wake = 1'b1;
    end
    foreach (parked[index]) begin
      if (wake || (grant_replay && parked[index].id == int'(kept_entry)))
        parked[index].woken = 1'b1;
    end

    // free vector: releases no waiter keeps come in, the last commit's entry goes out
    want_index = -1;
    for (int entry = WBS - 1; entry >= 0; entry--) if (b_free[entry]) want_index = entry;
    if (wb_free_valid !== (b_free != '0) ||
        (b_free != '0 && int'(wb_free_index) != want_index)) begin
      fail($sformatf(
           "free write-back entry %b %0d, model %b %0d",
           wb_free_valid,
           wb_free_index,
           b_free != '0,
           want_index
           ));
    end
    if (wb_take) b_free[commit.wb] = 1'b0;
    b_free = b_free | wb_spare;

    // commit of the op leaving T4
    record = '0;
    owner  = keep_owner(pipe[depth]);
    if (pipe[depth].kind != K_NONE) record = decide(pipe[depth]);
    if (record.valid && record.op == OP_FLUSH) last_step_commit = cycles;
    if (owner) begin
      if (record.victim || record.outcome == OUT_WR_AROUND) keeps_taken++;
      else keeps_returned++;
      if (pipe[depth].kind == K_MAINT) keeper_commits++;
    end
    commit   <= record;
    keep_end <= record.valid && owner;

    // issue at T0
    issued.kind = K_NONE;
    if (install_go) begin
      issued = '{kind: K_INSTALL, maint: '0, mshr: install_mshr, line: mshrs[install_mshr].line,
                 set: mshrs[install_mshr].set, part: 0, victim_way: -1, keeper: 1'b0, parked_id: -1, wanted_at: cycles, issued_at: 0};
      mshrs[install_mshr].sent = 1'b1;
      install_want = 1'b0;
    end else if (parked_go) begin
      issued = parked[0].op;
      parked[0].inflight = 1'b1;
      parked[0].woken    = 1'b0;
    end else if (maint_go) begin
      issued = '{
        kind: K_MAINT,
        maint: go_maint,
        mshr: 0,
        line: '0,
        set: int'(go_maint.set),
        part: 0,
        victim_way: -1,
        keeper: go_keeper,
        parked_id: -1,
        wanted_at: cycles,
        issued_at: cycles
      };
      if (go_from_land) land_valid = 1'b0;
    end else if (traffic_go) begin
      issued = traffic_op;
      issued.issued_at = cycles;
      traffic_want = 1'b0;
      traffic_replay = 1'b0;
    end
    for (int stage = int'(depth); stage > 1; stage--) pipe[stage] = pipe[stage-1];
    pipe[1] = issued;

    // an offer taken that did not issue lands
    land_urgent = go_from_land && land_valid && (land_urgent || snap_maint.urgent);
    if (offer_taken && !maint_go) begin
      land_valid  = 1'b1;
      land_maint  = snap_maint;
      land_keeper = snap_keeper;
    end
    maint_ready <= next_ready();

    // The oldest parked op is offered as the owner of the next release when it waits for an
    // entry, unless it is in T4, where its commit would come before the keep.
    keep_replay_valid <= parked.size() > 0 && parked[0].wb_need &&
                         !(pipe[depth].kind != K_NONE && pipe[depth].parked_id == parked[0].id);
    keep_replay_entry <= (parked.size() > 0) ? REPLAY_W'(parked[0].id) : '0;

    // next install request
    if (!install_want) begin
      for (int entry = 0; entry < MSHRS; entry++) begin
        if (mshrs[entry].valid && !mshrs[entry].sent && mshrs[entry].install_at <= cycles) begin
          install_want = 1'b1;
          install_mshr = entry;
          break;
        end
      end
    end

    for (int entry = 0; entry < MSHRS; entry++) begin
      if (mshrs[entry].valid && mshrs[entry].installed && mshrs[entry].retire_at <= cycles) begin
        mshrs[entry].valid  = 1'b0;
        mshrs[entry].marked = 1'b0;
      end
      marked_next[entry] = mshrs[entry].valid && mshrs[entry].marked;
    end
    // The marks leave slc_mshr through a register, a cycle after their entries change.
    mshr_marked <= marked_late;
    marked_late = marked_next;

  endtask

  logic [MSHRS-1:0] marked_late;

  // TRAFFIC
  int populated[PopulatedSets];

  // Lines are never used twice, so no line is held by two write-back entries. Populated
  // lines take tags below 1,000 that differ within a set.
  int unsigned traffic_tag = 1000;

  // New ops that may still park, as the park credit of the tag pipeline counts them
  function automatic int unsigned may_park();
    int unsigned count;
    count = parked.size() + int'(traffic_want);
    for (int stage = 1; stage <= int'(depth); stage++) begin
      if (pipe[stage].kind inside {K_MISS, K_AROUND} && pipe[stage].parked_id < 0) count++;
    end
    return count;
  endfunction

  task automatic traffic_step();
    if (snap_init_done && !traffic_want && may_park() < ParkedMax && $urandom_range(
        0, 99
      ) < traffic_pct) begin
      int    set;
      kind_e kind;
      set = populated[$urandom_range(0, PopulatedSets - 1)];
      kind = ($urandom_range(0, 9) == 0) ? K_AROUND : K_MISS;
      if (hit_pct != 0 && $urandom_range(0, 99) < hit_pct) kind = K_HIT;
      traffic_op = '{kind: kind, maint: '0, mshr: 0,
                     line: make_line(set, traffic_tag++), set: set,
                     part: $urandom_range(0, 3), victim_way: -1, keeper: 1'b0, parked_id: -1, wanted_at: cycles, issued_at: 0};
      traffic_want = 1'b1;
    end
  endtask

  // WALKER REFERENCE
  // The schedule follows the walker section of the decay specification.
  int unsigned pass_start;      // first cycle of the pass
  int unsigned pass_number;
  int unsigned walk_issued;
  int unsigned walk_committed;
  bit          pass_late;
  bit          late_now;
  int unsigned lates_seen;
  int unsigned lates_expected;
  int unsigned passes_done;
  int unsigned scrubs_checked;
  int unsigned urgent_steps;
  bit          walk_started;
  bit          urgent_rule_q;
  walk_cfg_t   walk_cfg_q;      // settings take effect one cycle after they change

  task automatic walker_check();
    int unsigned elapsed;
    int unsigned scrub_shift;
    bit          rule_now;
    if (!walk_started) begin
      if (snap_init_done) begin
        walk_started   = 1'b1;
        pass_start     = cycles + 1;
        pass_number    = 0;
        walk_issued    = 0;
        walk_committed = 0;
        pass_late      = 1'b0;
        late_now       = 1'b0;
        urgent_rule_q  = 1'b0;
      end
      walk_cfg_q = walk_cfg;
      return;
    end

    // next pass: on schedule, or right after the last commit of a late pass
    if (cycles >= pass_start && walk_committed == SETS &&
        (pass_late || cycles == pass_start + PassCycles - 1)) begin
      passes_done++;
      pass_start = cycles + 1;
      pass_number++;
      walk_issued    = 0;
      walk_committed = 0;
      pass_late      = 1'b0;
    end
    elapsed = cycles - pass_start;

    // late pulse one cycle after the pass reaches 2^12 cycles unfinished
    if (snap_late != (late_now && cycles == pass_start + PassCycles)) begin
      fail($sformatf("walker late pulse %0d, expected %0d", snap_late, late_now));
    end
    if (snap_late) lates_seen++;
    late_now = 1'b0;
    if (cycles == pass_start + PassCycles - 1 && walk_committed < SETS) begin
      pass_late = 1'b1;
      late_now  = 1'b1;
      lates_expected++;
    end

    rule_now = pass_late || (walk_issued * Schedule < elapsed * SETS);

    // The urgency is shown in every cycle, whatever the channel carries.
    if (cycles > pass_start && snap_maint.urgent != urgent_rule_q) begin
      fail($sformatf(
           "walker urgency %0d on %s with %0d sets after %0d cycles",
           snap_maint.urgent,
           snap_valid ? snap_maint.op.name() : "no step",
           walk_issued,
           elapsed
           ));
    end
    if (snap_valid && snap_maint.op == OP_WALK) begin
      if (int'(snap_maint.set) != walk_issued) begin
        fail($sformatf("walk step on set %0d, expected %0d", snap_maint.set, walk_issued));
      end
      if (cycles < pass_start) fail("walk step before its pass started");
      scrub_shift = (walk_cfg_q.scrub_shift > 10) ? 10 : walk_cfg_q.scrub_shift;
      if (snap_maint.scrub != (walk_cfg_q.scrub_en &&
                               (walk_issued % (1 << scrub_shift)) == (pass_number % (1 << scrub_shift)))) begin
        fail($sformatf("pass %0d set %0d scrub %0d", pass_number, walk_issued, snap_maint.scrub));
      end
      if (snap_maint.scrub && int'(snap_maint.scrub_way) != (pass_number >> scrub_shift) % 16) begin
        fail($sformatf("pass %0d scrub way %0d", pass_number, snap_maint.scrub_way));
      end
      if (snap_maint.scrub) scrubs_checked++;
      if (maint_ready) begin
        walk_issued++;
        if (snap_maint.urgent) urgent_steps++;
      end
    end
    urgent_rule_q = rule_now;

    if (commit.valid && commit.op == OP_WALK) walk_committed++;
    walk_cfg_q = walk_cfg;
  endtask

  // INITIALIZATION CHECK
  // Every set once, a refused step offered again unchanged, nothing else offered before
  // init_done, and init_done eight cycles after the last step was taken
  bit          init_seen [SETS];
  int unsigned init_steps;
  int unsigned init_refusals;
  int unsigned init_last_taken;
  bit          init_refused;
  int          init_refused_set;
  bit          init_checked;

  int unsigned init_cycles;     // cycles since reset

  task automatic init_check();
    init_cycles++;
    if (snap_init_done) begin
      if (!init_checked) begin
        init_checked = 1'b1;
        if (init_steps != SETS)
          fail($sformatf("init_done after %0d initialization steps", init_steps));
        if (cycles - 1 - init_last_taken != 8) begin
          fail($sformatf(
               "init_done rose %0d cycles after the last initialization step",
               cycles - 1 - init_last_taken
               ));
        end
      end
      return;
    end
    // The step register loads in the first cycle after reset, so nothing is offered in it.
    if (!snap_valid) begin
      if (init_steps < SETS && init_cycles > 1) fail("no initialization step offered");
      return;
    end
    if (snap_maint.op != OP_INIT) begin
      fail($sformatf("%s step offered before init_done", snap_maint.op.name()));
      return;
    end
    if (init_steps == SETS) fail("initialization step offered after the last set");
    if (init_refused && int'(snap_maint.set) != init_refused_set) begin
      fail($sformatf(
           "refused initialization step of set %0d replaced by set %0d",
           init_refused_set,
           snap_maint.set
           ));
    end
    init_refused = !maint_ready;
    init_refused_set = int'(snap_maint.set);
    if (!maint_ready) begin
      init_refusals++;
    end else begin
      if (init_seen[snap_maint.set]) fail($sformatf("set %0d initialized twice", snap_maint.set));
      init_seen[snap_maint.set] = 1'b1;
      init_steps++;
      init_last_taken = cycles;
    end
  endtask

  // FLUSH CHECKS
  bit          marks_seen;
  bit          offer_waiting;    // a flush step was offered and not taken
  int          offer_set;
  bit          offer_owed;       // a withdrawn flush step must come back first
  int unsigned withdrawals;

  // A flush step on offer and not taken stays on offer, gives way to an urgent walk step, or
  // is withdrawn when a step starts to wait, and a step that gave way comes back first. A
  // resumed step goes ahead of the step in the offer register, so it is followed apart.
  bit          offer_resumed;    // the step on offer in the cycle before was a resumed one

  task automatic offer_check();
    if (offer_waiting && (m_wait || wait_start_now)) begin
      offer_waiting = 1'b0;
    end else if (offer_waiting && snap_valid && snap_maint.op == OP_WALK) begin
      if (!snap_maint.urgent) fail("flush step withdrawn for a walk step on schedule");
      withdrawals++;
      if (!offer_resumed) offer_owed = 1'b1;
    end else if (offer_waiting && !(snap_valid && snap_maint.op == OP_FLUSH)) begin
      fail("flush step withdrawn without an urgent walk step or a write-back wait");
    end
    if (snap_valid && snap_maint.op == OP_FLUSH && !m_resume &&
        (offer_owed || (offer_waiting && !offer_resumed))) begin
      if (int'(snap_maint.set) != offer_set) begin
        fail($sformatf(
             "flush step on set %0d after a withdrawn step on set %0d", snap_maint.set, offer_set));
      end
      offer_owed = 1'b0;
    end
    offer_waiting = snap_valid && snap_maint.op == OP_FLUSH && !maint_ready;
    offer_resumed = m_resume;
    if (offer_waiting && !m_resume) offer_set = int'(snap_maint.set);
  endtask

  // FLUSH STEP REFERENCE
  // Two offer registers, in order, take the next step whenever one of them was free at the
  // start of the cycle: a revisit first, else the sweep pointer while the flush holds fewer
  // than StepTokens sets in the revisit list, the offer registers, flight, the wait and the
  // push register. A resumed step goes ahead of them. Revisits are pushed in the cycle after
  // the commit that asks for them, and an install asks for one when its MSHR shows marked in
  // that cycle.
  localparam int unsigned OfferDepth = 2;
  localparam int unsigned StepTokens = 10;
  localparam int unsigned RevisitBound = StepTokens - 2 + MSHRS;

  int          s_sweep = SETS;
  int          s_offer [$];
  int          s_revisit [$];
  int unsigned s_inflight;
  int unsigned s_steps;
  int unsigned s_revisits;
  int unsigned s_revisit_most;
  bit          s_push_flush;
  bit          s_install_check;
  int          s_push_set;
  int          s_install_mshr;

  function automatic int unsigned s_tokens();
    return s_revisit.size() + s_offer.size() + s_inflight + int'(m_wait || m_resume) +
           int'(s_push_flush);
  endfunction

  task automatic step_check();
    bit flush_offered;
    bit flush_expected;
    flush_offered  = snap_valid && snap_maint.op == OP_FLUSH;
    flush_expected = snap_init_done && (m_resume || (s_offer.size() > 0 && !m_wait));
    if (flush_offered && !flush_expected) begin
      fail($sformatf("flush step on set %0d offered, model has none", snap_maint.set));
    end
    if (flush_expected && !flush_offered && !(snap_valid && snap_maint.op == OP_WALK &&
                                              snap_maint.urgent)) begin
      fail("flush step not offered, and no urgent walk step instead");
    end
    if (flush_offered && !m_resume && s_offer.size() > 0 &&
        int'(snap_maint.set) != s_offer[0]) begin
      fail($sformatf("flush step on set %0d, model offers set %0d", snap_maint.set, s_offer[0]));
    end

    // ready patterns seen on consecutive flush offers
    if (flush_offered) begin
      ready_history = {ready_history[PatternBits-2:0], maint_ready};
      ready_run++;
      if (ready_run >= PatternBits) ready_seen[ready_history] = 1'b1;
    end else begin
      ready_run = 0;
    end

    // next step, from the state at the start of the cycle
    if (snap_busy && !snap_mark && s_offer.size() < OfferDepth) begin
      if (s_revisit.size() > 0) begin
        s_offer.push_back(s_revisit.pop_front());
      end else if (s_sweep < SETS && s_tokens() < StepTokens) begin
        s_offer.push_back(s_sweep);
        s_sweep++;
      end
    end
    if (snap_mark) s_sweep = 0;

    if (flush_offered && maint_ready) begin
      s_inflight++;
      s_steps++;
      if (!m_resume) void'(s_offer.pop_front());
    end
    if (commit.valid && commit.op == OP_FLUSH) begin
      if (s_inflight == 0) fail("flush commit without a step in flight");
      else s_inflight--;
    end
    if (s_push_flush || (s_install_check && mshr_marked[s_install_mshr])) begin
      s_revisit.push_back(s_push_set);
      s_revisits++;
      if (s_revisit.size() > RevisitBound) begin
        fail($sformatf("revisit list holds %0d sets, bound %0d", s_revisit.size(), RevisitBound));
      end
      if (s_revisit.size() > s_revisit_most) s_revisit_most = s_revisit.size();
    end
    s_push_flush    = snap_busy && commit.valid && commit.op == OP_FLUSH && commit.again &&
                      !wait_start_now;
    s_install_check = snap_busy && commit.valid && commit.op == OP_INSTALL;
    s_push_set      = int'(commit.set);
    s_install_mshr  = int'(commit.mshr);
  endtask

  // WRITE-BACK WAIT REFERENCE
  // A flush step that finds no entry commits OUT_SKIP with again. If no step waits, it waits
  // from the next cycle, no flush step is offered, and a keep for the flush sends it again as
  // the owner of the kept entry.
  bit          m_wait;
  bit          m_resume;
  int          m_wait_set;
  bit          wait_start_now;
  int unsigned waits;
  int unsigned resumes;
  int unsigned keeps_taken;
  int unsigned keeps_returned;
  int unsigned keeper_commits;

  task automatic wait_check();
    if (flush_wait !== m_wait) fail($sformatf("flush wait %b, model %b", flush_wait, m_wait));
    if (snap_valid && snap_maint.op == OP_FLUSH && m_wait)
      fail("flush step offered while one waits");
    if (snap_valid && snap_maint.op == OP_FLUSH && m_resume &&
        (int'(snap_maint.set) != m_wait_set || !snap_keeper)) begin
      fail($sformatf(
           "flush step on set %0d keeper %b offered for the waiting step on set %0d",
           snap_maint.set,
           snap_keeper,
           m_wait_set
           ));
    end
    if (snap_keeper && !(snap_valid && snap_maint.op == OP_FLUSH && m_resume))
      fail("keeper mark without a resumed flush step");
    if (snap_valid && maint_ready && snap_maint.op == OP_FLUSH && m_resume) begin
      m_resume = 1'b0;
      resumes++;
    end
    if (wait_start_now) begin
      m_wait     = 1'b1;
      m_wait_set = int'(commit.set);
      waits++;
    end else if (grant_flush) begin
      if (!m_wait) fail("write-back entry kept for a flush step that does not wait");
      m_wait   = 1'b0;
      m_resume = 1'b1;
    end
  endtask

  // KEEP REFERENCE
  // A release, or a kept entry its owner did not take, is kept when no keep is active and a
  // step or parked op waits: the lowest such entry, for the flush or the parked op, in turns
  // when both wait.
  bit          k_kept;
  int          k_index;
  bit          k_flush;
  int          k_entry;
  bit          k_last_flush;
  bit          k_grant_flush;
  bit          k_grant_replay;
  bit          k_end_q;         // the owner committed in the last cycle
  bit          k_took_q;        // and took the kept entry
  int unsigned keeps_flush;
  int unsigned keeps_replay;
  int unsigned keep_turns;
  int unsigned keep_since;
  int unsigned keep_longest;    // cycles from a keep to its owner's commit

  task automatic keep_check();
    bit           returned;
    bit [WBS-1:0] offered;
    bit [WBS-1:0] want_spare;
    bit           grant;
    bit           to_flush;
    int           index;
    bit           took;
    if (kept_valid !== (k_kept && !k_end_q))
      fail($sformatf("kept_valid %b, model %b", kept_valid, k_kept && !k_end_q));
    if (k_kept && (int'(kept_index) != k_index || kept_flush !== k_flush ||
                   (!k_flush && int'(kept_entry) != k_entry))) begin
      fail($sformatf(
           "entry %0d kept for %s %0d, model %0d for %s %0d",
           kept_index,
           kept_flush ? "the flush" : "parked op",
           kept_entry,
           k_index,
           k_flush ? "the flush" : "parked op",
           k_entry
           ));
    end
    if (grant_flush !== k_grant_flush || grant_replay !== k_grant_replay)
      fail($sformatf(
           "grants %b%b, model %b%b", grant_flush, grant_replay, k_grant_flush, k_grant_replay));
    returned = k_kept && k_end_q && !k_took_q;
    took = keep_end && wb_take && int'(commit.wb) == k_index;
    offered = wb_freed;
    if (returned) offered[k_index] = 1'b1;
    grant = (!k_kept || k_end_q) && offered != '0 && (flush_wait || keep_replay_valid);
    to_flush = flush_wait && (!keep_replay_valid || !k_last_flush);
    index = -1;
    for (int entry = WBS - 1; entry >= 0; entry--) if (offered[entry]) index = entry;
    want_spare = offered;
    if (grant) want_spare[index] = 1'b0;
    if (wb_spare !== want_spare) fail($sformatf("spare %h, model %h", wb_spare, want_spare));
    k_grant_flush  = grant && to_flush;
    k_grant_replay = grant && !to_flush;
    if (k_kept && keep_end && cycles - keep_since > keep_longest)
      keep_longest = cycles - keep_since;
    if (grant) begin
      keep_since = cycles;
      if (flush_wait && keep_replay_valid) keep_turns++;
      if (to_flush) keeps_flush++;
      else keeps_replay++;
      k_kept       = 1'b1;
      k_index      = index;
      k_flush      = to_flush;
      k_entry      = int'(keep_replay_entry);
      k_last_flush = to_flush;
    end else if (k_end_q) begin
      k_kept = 1'b0;
    end
    k_end_q  = keep_end;
    k_took_q = took;
  endtask

  task automatic flush_check();
    wait_start_now = commit.valid && commit.op == OP_FLUSH && commit.outcome == OUT_SKIP &&
                     commit.again && !m_wait && !m_resume;
    offer_check();
    step_check();
    wait_check();
    keep_check();
    if (!running_valid) return;
    if (snap_mark) begin
      if (!snap_busy) fail("flush busy low in the mark cycle");
      if (snap_sel != running) fail("flush selector differs from the command");
      marks_seen = 1'b1;
    end
    if (snap_busy && snap_sel != running) fail("flush selector changed while busy");
    if (snap_valid && maint_ready && snap_maint.op == OP_FLUSH && !snap_busy)
      fail("flush step while not busy");
  endtask

  // BENCH PROCESS
  always @(posedge clk) begin
    if (!rst_n) begin
      commit       <= '0;
      keep_end     <= 1'b0;
      wr_valid     <= 1'b0;
      wb_ack_valid <= 1'b0;
      keep_replay_valid <= 1'b0;
      mshr_marked  <= '0;
      marked_late = '0;
      maint_ready <= 1'b0;
      land_valid   = 1'b0;
      land_urgent  = 1'b0;
      install_want = 1'b0;
      traffic_want = 1'b0;
      traffic_replay = 1'b0;
      walk_started = 1'b0;
      b_free       = '1;
      for (int stage = 0; stage <= MaxDepth; stage++) pipe[stage].kind = K_NONE;
    end else begin
      init_check();
      walker_check();
      flush_check();
      model_step();
      traffic_step();
    end
    cycles++;
  end

  task automatic check_done();
    int unsigned left;
    left = 0;
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        tag_t entry;
        entry = tags[set][way];
        if (entry.valid && !exempt.exists(entry.line) && line_matches(running, set, way)) begin
          left++;
          if (left <= 5)
            fail($sformatf(
                 "line %0h in set %0d way %0d still matches after the flush", entry.line, set, way
                 ));
        end
      end
    end
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (mshrs[entry].valid && mshrs[entry].marked && !mshrs[entry].installed) begin
        fail($sformatf("marked MSHR %0d not installed at done", entry));
      end
    end
    for (int entry = 0; entry < WBS; entry++) begin
      if (!wbs[entry].valid || wbs[entry].acked) continue;
      if (wbs[entry].alloc_at <= started_at)
        fail($sformatf("write-back %0d pending at the start not acked", entry));
      if (wbs[entry].by_flush) fail($sformatf("write-back %0d of the flush not acked", entry));
      if (wbs[entry].selected && wbs[entry].alloc_at <= last_step_commit) begin
        fail($sformatf("write-back %0d of selected line %0h not acked", entry, wbs[entry].line));
      end
    end
  endtask

  // POPULATION
  function automatic bit line_in_wb(line_addr_t line);
    foreach (wbs[entry]) if (wbs[entry].valid && wbs[entry].line == line) return 1'b1;
    return 1'b0;
  endfunction

  task automatic populate(int dirty_pct, int fill_pct);
    for (int index = 0; index < PopulatedSets; index++) begin
      int set;
      set = populated[index];
      for (int way = 0; way < WAYS; way++) begin
        if (pending[set][way]) continue;
        if ($urandom_range(0, 99) < fill_pct) begin
          tags[set][way] = '{
            valid: 1'b1,
            dirty: ($urandom_range(0, 99) < dirty_pct),
            part: $urandom_range(0, 3),
            line: make_line(set, way + 16 * $urandom_range(0, 61))
          };
          while (line_in_wb(
            tags[set][way].line
          )) begin
            tags[set][way].line = make_line(set, way + 16 * $urandom_range(0, 61));
          end
        end else begin
          tags[set][way].valid = 1'b0;
        end
      end
    end
  endtask

  bit          cmd_toggle;  // toggle of the last command sent
  int unsigned dut_revisit_most;

  always @(posedge clk) begin
    if (int'(dut.revisit_count) > int'(dut_revisit_most)) dut_revisit_most = dut.revisit_count;
  end

  task automatic run_flush(flush_cmd_t cmd);
    int unsigned timeout;
    cmd_toggle   = !cmd_toggle;
    cmd.toggle   = cmd_toggle;
    running      = cmd;
    running.start = 1'b0;
    running_valid = 1'b1;
    exempt.delete();
    selected_lines.delete();
    for (int set = 0; set < SETS; set++) swept[set] = 1'b0;
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (tags[set][way].valid && selected(
            running, tags[set][way].line, way, tags[set][way].part
          )) begin
          selected_lines[tags[set][way].line] = 1'b1;
        end
      end
    end
    for (int entry = 0; entry < WBS; entry++) begin
      wbs[entry].selected = wbs[entry].valid && !wbs[entry].acked;
    end
    @(negedge clk);
    flush_cmd = cmd;
    flush_cmd.start = 1'b1;
    started_at = cycles;
    last_step_commit = cycles;
    marks_seen = 1'b0;
    @(negedge clk);
    flush_cmd.start = 1'b0;
    if (!flush_busy) fail("flush busy not raised in the cycle after the start");
    timeout = 0;
    while (flush_busy) begin
      if (flush_done === cmd_toggle) fail("done toggle returned while the flush runs");
      @(negedge clk);
      timeout++;
      if (timeout > flush_timeout) begin
        fail($sformatf(
             "flush never finished: model %0d offers, %0d revisits, %0d in flight, sweep %0d, wait %0b resume %0b, landing %0b, ready %0b, marked %h",
             s_offer.size(),
             s_revisit.size(),
             s_inflight,
             s_sweep,
             m_wait,
             m_resume,
             land_valid,
             maint_ready,
             mshr_marked
             ));
        $display(
          "dut: sweep_open %0b tracked %h busy %h inflight %0d offers %b revisit %0d wait %0b resume %0b push %0b install %0b sweep %0d",
          dut.sweep_open, dut.tracked_q, wb_busy, dut.inflight_q, dut.offer_valid_q,
          dut.revisit_count, dut.wait_q, dut.resume_q, dut.push_flush_q, dut.install_check_q,
          dut.sweep_q);
        break;
      end
    end
    if (flush_done !== cmd_toggle) fail("done toggle not returned when the flush ended");
    if (!marks_seen) fail("no flush mark pulse");
    if (s_offer.size() != 0 || s_revisit.size() != 0 || s_inflight != 0 || s_sweep != SETS) begin
      fail($sformatf(
           "flush done with %0d steps on offer, %0d revisits, %0d in flight, sweep at %0d in the model",
           s_offer.size(),
           s_revisit.size(),
           s_inflight,
           s_sweep
           ));
    end
    check_done();
    $display("flush op %0d sel %0d took %0d cycles", cmd.op, cmd.sel, cycles - started_at);
    running_valid = 1'b0;
    repeat (20) @(negedge clk);
  endtask

  // A miss in an early set of the sweep whose install is held back, so a marked MSHR installs
  // long after the sweep has passed its set
  // A directed op waits for the traffic slot and for park credit
  task automatic wait_shot_slot();
    while (traffic_want || may_park() >= ParkedMax) @(negedge clk);
  endtask

  // A directed miss that parked replays by itself, so it is not sent again meanwhile.
  function automatic bit line_parked(line_addr_t line);
    foreach (parked[index]) if (parked[index].op.line == line) return 1'b1;
    return 1'b0;
  endfunction

  task automatic open_slow_miss(int set, int part, int tag);
    line_addr_t line;
    int         mshr;
    line = make_line(set, tag);
    mshr = -1;
    for (int attempt = 0; attempt < 200 && mshr < 0; attempt++) begin
      wait_shot_slot();
      traffic_op = '{kind: K_MISS, maint: '0, mshr: 0, line: line, set: set, part: part,
                     victim_way: -1, keeper: 1'b0, parked_id: -1, wanted_at: cycles, issued_at: 0};
      traffic_replay = 1'b1;
      traffic_want = 1'b1;
      repeat (depth + 2) @(negedge clk);
      while (line_parked(line)) @(negedge clk);
      for (int entry = 0; entry < MSHRS; entry++) begin
        if (mshrs[entry].valid && mshrs[entry].line == line) mshr = entry;
      end
    end
    if (mshr < 0) begin
      fail($sformatf("no MSHR opened for the slow miss in set %0d", set));
    end else begin
      mshrs[mshr].install_at = cycles + 2000;
    end
  endtask

  function automatic flush_cmd_t random_cmd();
    flush_cmd_t cmd;
    cmd       = '0;
    cmd.op    = flush_op_e'($urandom_range(1, 3));
    cmd.sel   = flush_sel_e'($urandom_range(0, 2));
    cmd.part  = PART_W'($urandom_range(0, 3));
    cmd.ways  = WAYS'($urandom) & WAYS'($urandom);
    cmd.base  = make_line($urandom_range(0, SETS - 1), $urandom_range(1, 500));
    cmd.lines = line_addr_t'($urandom_range(0, 400_000));
    return cmd;
  endfunction

  // STIMULUS
  initial begin
    flush_cmd    = '0;
    walk_cfg     = '0;
    depth        = 4;
    cmd_toggle   = 1'b0;
    traffic_pct  = 0;
    stall_until  = 0;
    init_refuse_pct = 0;
    ack_min      = 10;
    ack_max      = 200;
    r1_mode      = 1'b0;
    flush_timeout = 60_000;
    hit_pct      = 0;
    ready_patterns = 1'b0;
    running      = '0;
    running_valid = 1'b0;
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        tags[set][way] = '{valid: 1'b0, dirty: 1'b0, part: 0, line: '0};
        pending[set][way] = 1'b0;
      end
    end
    for (int entry = 0; entry < MSHRS; entry++) mshrs[entry].valid = 1'b0;
    for (int entry = 0; entry < WBS; entry++) wbs[entry].valid = 1'b0;
    for (int index = 0; index < PopulatedSets; index++)
    populated[index] = $urandom_range(0, SETS - 1);
    if (!$value$plusargs("test=%s", test_name)) test_name = "walk";

    // No step is taken for the first 300 cycles, then 30 percent are refused.
    if (test_name == "init_stall") begin
      stall_until = 300;
      init_refuse_pct = 30;
    end

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait (init_done);
    repeat (3) @(negedge clk);

    case (test_name)
      "walk": begin
        // Passes under light and heavy traffic, one starved into lateness, scrub settings
        // changed between passes.
        walk_cfg = '{scrub_en: 1'b1, scrub_shift: 4'd0};
        traffic_pct = 20;
        repeat (9000) @(negedge clk);
        walk_cfg = '{scrub_en: 1'b1, scrub_shift: 4'd2};
        traffic_pct = 100;
        repeat (9000) @(negedge clk);
        walk_cfg = '{scrub_en: 1'b1, scrub_shift: 4'd15};
        // The stall starts with a pass, so that pass is left far too few cycles.
        while (!(walk_issued == 0 && cycles >= pass_start)) @(negedge clk);
        stall_until = cycles + 3500;
        repeat (12000) @(negedge clk);
        walk_cfg = '{scrub_en: 1'b0, scrub_shift: 4'd1};
        traffic_pct = 50;
        repeat (6000) @(negedge clk);
        if (lates_expected == 0 || lates_seen != lates_expected)
          fail($sformatf("%0d late passes, %0d expected", lates_seen, lates_expected));
        if (passes_done < 8) fail($sformatf("only %0d passes", passes_done));
        if (urgent_steps == 0 || scrubs_checked == 0) fail("no urgent or scrub step seen");
        $display("%0d passes, %0d late, %0d urgent steps, %0d scrub steps", passes_done,
                 lates_seen, urgent_steps, scrubs_checked);
      end
      "walk_starved": begin
        // The walker runs ahead on an idle pipeline, and read hits start to want every slot
        // just as the last step of the pass is offered. That step lands on schedule with no
        // step behind it and must still go before the deadline, and later passes get their
        // slots only as urgent steps.
        while (walk_issued != SETS - 2) @(negedge clk);
        hit_pct = 100;
        traffic_pct = 100;
        repeat (3) @(negedge clk);
        if (!(land_valid && int'(land_maint.set) == SETS - 1 && !land_maint.urgent))
          fail("the last walk step of the pass did not land on schedule");
        repeat (5 * PassCycles) @(negedge clk);
        if (lates_seen != 0 || lates_expected != 0)
          fail($sformatf("%0d late passes under a hit stream", lates_expected));
        if (passes_done < 4) fail($sformatf("only %0d passes under a hit stream", passes_done));
        if (urgent_steps == 0) fail("no urgent walk step under a hit stream");
        $display("%0d passes, %0d urgent walk steps, longest wait of a hit %0d cycles",
                 passes_done, urgent_steps, hit_wait_longest);
      end
      "flush_way": begin
        // Flush by way with many dirty lines and few write-back entries, so steps run out of
        // entries and revisit their sets.
        ack_min = 50;
        ack_max = 600;
        populate(80, 90);
        run_flush('{start: 1'b0, toggle: 1'b0, op: FLUSH_CLEAN_INV, sel: SEL_WAY, part: '0,
                  base: '0, lines: '0, ways: 16'h0F0F});
        populate(80, 90);
        run_flush('{start: 1'b0, toggle: 1'b0, op: FLUSH_CLEAN, sel: SEL_WAY, part: '0,
                  base: '0, lines: '0, ways: 16'hFFFF});
        populate(60, 90);
        traffic_pct = 30;
        run_flush('{start: 1'b0, toggle: 1'b0, op: FLUSH_INV, sel: SEL_WAY, part: '0,
                  base: '0, lines: '0, ways: 16'h8001});
      end
      "flush_speed": begin
        // Without traffic and matches the sweep must issue a step nearly every cycle once the
        // walker has finished its pass. Started with the pass, it leaves the walker the slots
        // of its schedule, 1,024 in 3,840 cycles.
        int unsigned begin_at;
        begin_at = cycles;
        run_flush('{start: 1'b0, toggle: 1'b0, op: FLUSH_CLEAN_INV, sel: SEL_PART, part: 4'd9,
                  base: '0, lines: '0, ways: '0});
        if (cycles - begin_at > SETS * Schedule / (Schedule - SETS) + 60) begin
          fail($sformatf(
               "sweep without matches beside the walker took %0d cycles", cycles - begin_at));
        end
        wait (walk_issued == SETS);
        @(negedge clk);
        begin_at = cycles;
        run_flush('{start: 1'b0, toggle: 1'b0, op: FLUSH_CLEAN_INV, sel: SEL_PART, part: 4'd9,
                  base: '0, lines: '0, ways: '0});
        if (cycles - begin_at > SETS + 60)
          fail($sformatf("sweep without matches took %0d cycles", cycles - begin_at));
      end
      "flush_marked": begin
        // MSHRs open at the start, one in each round installing long after the sweep passed its set.
        traffic_pct = 60;
        r1_mode = 1'b1;
        populate(50, 60);
        repeat (1500) @(negedge clk);
        traffic_pct = 10;
        for (int round = 0; round < 3; round++) begin
          open_slow_miss(1 + round, round, 8_000_000 + round);
          run_flush('{start: 1'b0, toggle: 1'b0, op: FLUSH_CLEAN_INV, sel: SEL_PART,
                    part: PART_W'(round), base: '0, lines: '0, ways: '0});
          traffic_pct = 60;
          repeat (800) @(negedge clk);
          traffic_pct = 10;
        end
        if (late_installs < 3)
          fail($sformatf("only %0d marked MSHRs installed late", late_installs));
        $display("%0d marked MSHRs installed late", late_installs);
      end
      "flush_r1": begin
        // A dirty selected line leaves by an unrelated eviction, or a write-around to a selected
        // address is pending, while the sweep is still on its way; done must wait for the B.
        r1_mode = 1'b1;
        ack_min = 20;
        ack_max = 100;
        for (int round = 0; round < 4; round++) begin
          flush_cmd_t cmd;
          populate(10, 60);
          cmd = '{
            start: 1'b0,
            toggle: 1'b0,
            op: (round % 2) ? FLUSH_INV : FLUSH_CLEAN,
            sel: SEL_RANGE,
            part: '0,
            base: '0,
            lines: line_addr_t'(SETS * 1000),
            ways: '0
          };
          fork
            run_flush(cmd);
            begin
              // evictions and write-arounds in sets the sweep has not reached
              int shots;
              shots = 0;
              repeat (3) @(negedge clk);
              for (int index = 0; index < PopulatedSets && shots < 4; index++) begin
                int set;
                set = populated[index];
                if (set < 600) continue;
                for (int way = 0; way < WAYS; way++) begin
                  line_addr_t victim;
                  if (!tags[set][way].valid || !tags[set][way].dirty || pending[set][way]) continue;
                  victim = tags[set][way].line;
                  shots++;
                  for (
                    int attempt = 0; attempt < 40 && tags[set][way].line == victim; attempt++
                  ) begin
                    wait_shot_slot();
                    traffic_op = '{kind: K_MISS, maint: '0, mshr: 0,
                                   line: make_line(set, 5_000_000 + 16 * index + way), set: set, part: 0,
                                   victim_way: way, keeper: 1'b0, parked_id: -1, wanted_at: cycles, issued_at: 0};
                    traffic_replay = 1'b1;
                    traffic_want = 1'b1;
                    repeat (8) @(negedge clk);
                    while (line_parked(
                      make_line(set, 5_000_000 + 16 * index + way)
                    ))
                    @(negedge clk);
                  end
                  break;
                end
              end
              for (int shot = 0; shot < 2; shot++) begin
                wait_shot_slot();
                traffic_replay = 1'b1;
                traffic_op = '{kind: K_AROUND, maint: '0, mshr: 0, line: make_line(900, 10 + shot),
                               set: 900, part: 0, victim_way: -1, keeper: 1'b0, parked_id: -1, wanted_at: cycles, issued_at: 0};
                traffic_want = 1'b1;
                @(negedge clk);
              end
            end
          join
        end
        if (r1_evictions == 0 || r1_arounds == 0)
          fail($sformatf(
               "%0d selected evictions, %0d selected write-arounds", r1_evictions, r1_arounds));
        $display("%0d selected lines evicted and %0d written around during sweeps", r1_evictions,
                 r1_arounds);
      end
      "walk_flush": begin
        // A CLEAN_INV of dirty lines under memory backpressure runs for several passes while
        // read hits take every slot they can, so the walker moves on its schedule. The walker
        // must keep it, and a flush step withdrawn for an urgent walk step must come back on
        // the same set.
        int unsigned passes_before;
        int unsigned urgent_before;
        ack_min = 200;
        ack_max = 400;
        populate(100, 100);
        hit_pct = 100;
        traffic_pct = 100;
        passes_before = passes_done;
        urgent_before = urgent_steps;
        fork
          run_flush('{start: 1'b0, toggle: 1'b0, op: FLUSH_CLEAN_INV, sel: SEL_WAY, part: '0,
                    base: '0, lines: '0, ways: 16'hFFFF});
          begin
            // stalls that catch a flush step on offer while the walker falls behind
            repeat (6000) @(negedge clk);
            for (int stall = 0; stall < 8 && withdrawals == 0 && flush_busy; stall++) begin
              while (flush_busy && !(maint_valid && maint.op == OP_FLUSH)) @(negedge clk);
              stall_until = cycles + 300;
              repeat (1500) @(negedge clk);
            end
          end
        join
        if (lates_seen != 0 || lates_expected != 0)
          fail($sformatf("%0d late passes during the flush", lates_seen));
        if (passes_done - passes_before < 4)
          fail($sformatf("only %0d passes during the flush", passes_done - passes_before));
        if (urgent_steps == urgent_before) fail("no urgent walk step during the flush");
        if (withdrawals == 0) fail("no flush step was withdrawn for an urgent walk step");
        traffic_pct = 0;
        hit_pct = 0;
        $display(
          "%0d passes and %0d urgent walk steps during the flush, %0d flush steps withdrawn, longest wait of a hit %0d cycles",
          passes_done - passes_before, urgent_steps - urgent_before, withdrawals, hit_wait_longest);
      end
      "init_stall": begin
        // The walker must start on time after a slow initialization.
        traffic_pct = 20;
        repeat (9000) @(negedge clk);
        if (init_refusals < 300)
          fail($sformatf("only %0d initialization steps refused", init_refusals));
        if (passes_done < 2) fail($sformatf("only %0d passes after initialization", passes_done));
        $display("%0d initialization steps refused, %0d passes", init_refusals, passes_done);
      end
      "flush_pressure": begin
        // CLEAN_INV of dirty lines under misses with dirty victims in a quarter of the cycles
        // and slow B responses. Misses and flush steps share the releases, and both finish.
        int unsigned begin_at;
        ack_min = 200;
        ack_max = 600;
        flush_timeout = 300_000;
        populate(100, 100);
        traffic_pct = 25;
        repeat (2000) @(negedge clk);
        begin_at = cycles;
        run_flush('{start: 1'b0, toggle: 1'b0, op: FLUSH_CLEAN_INV, sel: SEL_WAY, part: '0,
                  base: '0, lines: '0, ways: 16'h00FF});
        traffic_pct = 0;
        for (int count = 0; count < 20_000 && (parked.size() != 0 || traffic_want); count++) begin
          @(negedge clk);
        end
        if (parked.size() != 0) fail($sformatf("%0d parked ops never replayed", parked.size()));
        if (keeps_flush == 0 || keeps_replay == 0 || keep_turns == 0) begin
          fail($sformatf(
               "keeps: %0d for the flush, %0d for parked ops, %0d with both waiting",
               keeps_flush,
               keeps_replay,
               keep_turns
               ));
        end
        if (resumes != keeps_flush)
          fail($sformatf("%0d flush steps resumed for %0d keeps", resumes, keeps_flush));
        $display(
          "flush under pressure took %0d cycles; %0d waits, %0d keeps for the flush, %0d for parked ops, %0d with both waiting; longest park %0d cycles, %0d replays",
          cycles - begin_at, waits, keeps_flush, keeps_replay, keep_turns, parked_longest,
          parked_replays);
      end
      "flush_ready": begin
        // Ready on flush offers follows every pattern of six cycles, through a CLEAN_INV with
        // revisits and write-back waits, then one by partition with marked MSHRs.
        int unsigned patterns;
        int unsigned revisits_before;
        ready_patterns = 1'b1;
        ack_min = 50;
        ack_max = 600;
        populate(80, 90);
        run_flush('{start: 1'b0, toggle: 1'b0, op: FLUSH_CLEAN_INV, sel: SEL_WAY, part: '0,
                  base: '0, lines: '0, ways: 16'hFFFF});
        if (waits == 0 || resumes == 0 || s_revisits == 0)
          fail($sformatf("%0d waits, %0d resumed, %0d revisits", waits, resumes, s_revisits));
        revisits_before = s_revisits;
        traffic_pct = 40;
        populate(60, 70);
        repeat (500) @(negedge clk);
        traffic_pct = 15;
        run_flush('{start: 1'b0, toggle: 1'b0, op: FLUSH_CLEAN_INV, sel: SEL_PART, part: 4'd2,
                  base: '0, lines: '0, ways: '0});
        if (s_revisits == revisits_before) fail("no revisit in the flush by partition");
        patterns = 0;
        foreach (ready_seen[pattern]) if (ready_seen[pattern]) patterns++;
        if (patterns != 2 ** PatternBits)
          fail($sformatf("%0d of %0d ready patterns seen", patterns, 2 ** PatternBits));
        $display("%0d flush steps, %0d revisits, %0d of %0d ready patterns seen", s_steps,
                 s_revisits, patterns, 2 ** PatternBits);
      end
      "flush_bound": begin
        // Every MSHR open in partition 7 and held back, then an INV by partition over sets full
        // of its lines, so that every step finds another line. A deeper model pipeline lets the
        // flush reach its step limit. The maintenance input then stalls while the marked MSHRs
        // install, and the revisit list must fill up to its bound and no further.
        for (int entry = 0; entry < MSHRS; entry++)
        open_slow_miss(700 + entry, 7, 9_000_000 + entry);
        foreach (mshrs[entry]) begin
          if (mshrs[entry].valid) mshrs[entry].install_at = cycles + 1_000_000;
        end
        for (int set = 0; set < 64; set++) begin
          for (int way = 0; way < WAYS; way++) begin
            tags[set][way] = '{
              valid: 1'b1,
              dirty: 1'b0,
              part: 7,
              line: make_line(set, way + 16)
            };
          end
        end
        depth = MaxDepth;
        fork
          run_flush('{start: 1'b0, toggle: 1'b0, op: FLUSH_INV, sel: SEL_PART, part: 4'd7,
                    base: '0, lines: '0, ways: '0});
          begin
            while (!(snap_busy && s_tokens() == StepTokens)) @(negedge clk);
            stall_until = cycles + 2000;
            while (s_inflight != 0 || s_push_flush) @(negedge clk);
            foreach (mshrs[entry]) begin
              if (mshrs[entry].valid && !mshrs[entry].installed) mshrs[entry].install_at = cycles;
            end
            for (int count = 0; count < 1000 && s_revisit.size() < RevisitBound; count++) begin
              @(negedge clk);
            end
            stall_until = cycles;
          end
        join
        if (s_revisit_most != RevisitBound || dut_revisit_most != RevisitBound) begin
          fail($sformatf(
               "revisit list reached %0d sets, %0d in the model, bound %0d",
               dut_revisit_most,
               s_revisit_most,
               RevisitBound
               ));
        end
        $display("revisit list reached %0d sets of %0d", dut_revisit_most, RevisitBound);
      end
      "flush_random": begin
        traffic_pct = 25;
        for (int round = 0; round < 8; round++) begin
          populate($urandom_range(0, 100), $urandom_range(10, 100));
          ack_max = $urandom_range(20, 1500);
          run_flush(random_cmd());
        end
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (!init_checked) fail("initialization never finished");
    $display(
      "write-back waits %0d, resumed %0d; keeps %0d for the flush, %0d for parked ops, %0d with both waiting, %0d taken, %0d given back, longest keep %0d cycles",
      waits, resumes, keeps_flush, keeps_replay, keep_turns, keeps_taken, keeps_returned,
      keep_longest);
    $display("%0d cycles, %0d errors", cycles, errors);
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

endmodule
