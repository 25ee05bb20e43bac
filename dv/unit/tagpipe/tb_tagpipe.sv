// Unit testbench of the tag pipeline against a reference model of the commit decisions.
module tb_tagpipe;
  import slc_pkg::*;
  import tb_trace_pkg::*;

`ifdef SLC_VARIANT_SLC2
  localparam int unsigned SliceBits = 1;
  localparam bit HasStamp = 1'b0;
  localparam int unsigned NumPorts = 2;
`else
  localparam int unsigned SliceBits = 3;
  localparam bit HasStamp = 1'b1;
  localparam int unsigned NumPorts = 4;
`endif
  localparam int unsigned SliceIndex = 1;
  localparam int unsigned Watchdog = 400_000;
  localparam int ParkWakeMargin = 4;  // cycles from a lookup to its park commit

  // Requests as the bench makes them: the pipe request and the fields it reads at commit
  typedef struct packed {
    logic                  write;
    logic                  full_line;
    line_addr_t            line;
    logic [BEATS-1:0]      beat_mask;
    logic                  crit_beat;
    logic [PART_W-1:0]     part;
    hint_e                 hint;
    logic                  excl;
    logic [PORT_W-1:0]     port;
    logic [S_ID_W-1:0]     id;
    logic [RB_SLOT_W-1:0]  rb_slot;
    logic [WR_SLOT_W-1:0]  wr_slot;
    logic [WDB_W-1:0]      wdb_slot;
  } full_req_t;

  // DUT CONNECTIONS
  logic               clk;
  logic               rst_n;
  logic               req_valid;
  logic               req_ready;
  req_t               req;
  req_fields_t        req_fields;
  logic               install_valid;
  logic               install_ready;
  install_req_t       install;
  logic               rcw_valid;
  logic               rcw_ready;
  rcw_req_t           rcw;
  logic               maint_valid;
  logic               maint_ready;
  maint_op_t          maint;
  line_addr_t         lookup_line;
  logic [SET_W-1:0]   lookup_set;
  logic               lookup_valid;
  mshr_cam_t          mshr_cam;
  wb_cam_t            wb_cam;
  logic [MSHRS-1:0]   mshr_freed;
  logic [WBS-1:0]     wb_freed;
  commit_t            commit;
  logic               ack_valid;
  wr_ack_t            ack;
  part_tables_t       tables;
  occ_evt_t           occ_evt;
  err_evt_t           err_evt;
  trace_t             trace;      // from the commit monitor bound into the DUT
  logic               data_ready;
  logic               init_done;
  flush_cmd_t         flush_sel;
  logic               pass_start;
  data_launch_t       launch;
  logic               read_ahead;
  logic               maint_keeper;
  logic               flush_wait;
  logic               grant_flush;

  slc_tagpipe #(
    .NUM_PORTS   (NumPorts),
    .SLICE_BITS  (SliceBits),
    .HAS_STAMP   (HasStamp)
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .slice_index_i     (SLICE_W'(SliceIndex)),
    .req_valid_i       (req_valid),
    .req_ready_o       (req_ready),
    .req_i             (req),
    .req_fields_i      (req_fields),
    .install_valid_i   (install_valid),
    .install_ready_o   (install_ready),
    .install_i         (install),
    .rcw_valid_i       (rcw_valid),
    .rcw_ready_o       (rcw_ready),
    .rcw_i             (rcw),
    .maint_valid_i     (maint_valid),
    .maint_ready_o     (maint_ready),
    .maint_i           (maint),
    .maint_keeper_i    (maint_keeper),
    .flush_wait_i      (flush_wait),
    .grant_flush_o     (grant_flush),
    .flush_sel_i       (flush_sel),
    .pass_start_o      (pass_start),
    .lookup_line_o     (lookup_line),
    .lookup_set_o      (lookup_set),
    .lookup_valid_o    (lookup_valid),
    .mshr_cam_i        (mshr_cam),
    .wb_cam_i          (wb_cam),
    .mshr_freed_i      (mshr_freed),
    .wb_freed_i        (wb_freed),
    .commit_o          (commit),
    .ack_valid_o       (ack_valid),
    .ack_o             (ack),
    .tables_i          (tables),
    .occ_evt_o         (occ_evt),
    .err_evt_o         (err_evt),
    .data_ready_i      (data_ready),
    .init_done_i       (init_done),
    .launch_o          (launch),
    .read_ahead_o      (read_ahead)
  );

  assign trace = dut.u_commit_mon.record;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // KNOBS
  string test_name;
  int    seed;
  int    mshr_limit;       // MSHRs the model offers
  int    wb_limit;
  int fill_min, fill_max;
  int retire_min, retire_max;
  int wb_full_min, wb_full_max;
  int wb_free_min, wb_free_max;
  int    stall_percent;    // data_ready low
  int    gap_percent;      // idle cycles between requests
  int    land_gap_percent; // cycles in which install, rewrite and maintenance offers are withdrawn
  bit    walker_behind;    // urgency shown on the maintenance input in every cycle
  int    error_percent;    // fill errors
  bit    mshr_hold;        // no MSHR retires until released by the test
  bit    wb_hold;          // no write-back entry is released
  int    race_percent;     // releases sent in the cycle of a read merge or forward into the entry

  // REFERENCE MODEL STATE
  typedef struct {
    bit         valid;
    bit         dirty;
    bit [3:0]   part;
    line_addr_t line;
    bit [1:0]   stamp;
  } model_tag_t;

  typedef struct {
    bit         busy;
    bit         closed;
    bit         allocating;
    bit         noalloc;
    line_addr_t line;
    int         set;
    int         way;
    int         reads;
    bit         dirty;
    bit         error;
    int         fill_at;
    int         retire_at;
    bit         install_sent;
  } model_mshr_t;

  typedef struct {
    bit         busy;
    bit         full;
    bit         victim;
    line_addr_t line;
    int         full_at;
    int         free_at;
  } model_wb_t;

  typedef struct {
    int   seq;
    full_req_t req;
    bit   parked;
    int   last_issue;   // cycle of acceptance or of the last park
    int   wait_mshr;    // MSHR of its last park, or -1
  } model_op_t;

  model_tag_t  model_tags [SETS][WAYS];
  bit [14:0]   model_plru [SETS];
  model_mshr_t model_mshr [MSHRS];
  model_wb_t   model_wb [WBS];
  model_op_t   model_ops [int];
  int          line_last_seq [line_addr_t];
  int          wb_freed_at [line_addr_t];
  int          mshr_freed_at [MSHRS];
  int          wb_full_cycle [WBS];
  int          wb_freed_cycle [WBS];
  bit [15:0]   mask_history [int][PARTS];
  bit          decay_history [int][PARTS];
  bit          armed_history [int][PARTS];
  bit [1:0]    epoch_history [int][PARTS];

  // Epoch view of the slice, rebuilt from the walk commits
  bit [1:0]    view_cur [PARTS];
  bit [1:0]    view_prev [PARTS];
  int          walk_pointer;
  int          pass_starts;
  int          rereads;       // tag reads repeated for an op held in T2
  int          walk_zero_commits;
  int          walk_restamps;  // stamps raised by walk steps

  // Maintenance steps: queued by the tests, issued in order, committed in order
  maint_op_t   maint_queue [$];
  maint_op_t   maint_issued [$];
  int          init_commits;
  int          init_done_at;
  bit          flush_revisit;    // a flush step with again set queues its set once more
  int          flush_steps;
  int          flush_again;
  int          walk_scrubs;
  int          dead_victims;

  // Rewrites: queued by the tests, issued in order, committed in order
  rcw_req_t    rcw_queue [$];
  rcw_req_t    rcw_issued [$];
  int          rcw_skips;

  // RAM outputs are scrambled in every cycle after which they carry no read
  bit          scramble;
  bit tag_read_next, tag_read_last;
  int tag_row_next, tag_row_last;
  bit plru_read_next, plru_read_last;

  typedef struct {
    bit         valid;
    bit [1:0]   port;
    bit [5:0]   id;
    line_addr_t line;
    int         stamp;
  } model_resv_t;
  model_resv_t model_resv [8];
  int          resv_clock;

  // Drive values of the cycle being decided, and of the cycle before
  bit drive_mshr_free_valid, decide_mshr_free_valid;
  int drive_mshr_free_index, decide_mshr_free_index;
  bit drive_wb_free_valid, decide_wb_free_valid;
  int drive_wb_free_index, decide_wb_free_index;
  bit [MSHRS-1:0] mshr_hidden;  // beyond mshr_limit, taken out of the DUT's free vector
  bit [WBS-1:0]   wb_hidden;
  mshr_cam_t      mshr_cam_next;  // registered CAM answers of the next cycle
  wb_cam_t        wb_cam_next;
  int             last_mshr_take;   // cycle of the last commit that took an MSHR
  int             last_wb_take;
  int             mshr_pair_parks;  // parks for want of an MSHR right behind a commit that took one
  int             wb_pair_parks;
  int             mshr_reuses;      // MSHR taken in the cycle after its release
  bit drive_keep_on, decide_keep_on;
  int drive_keep_index, decide_keep_index;
  bit drive_keep_flush, decide_keep_flush;
  int drive_keep_key, decide_keep_key;
  int             wb_reuses;
  int             mshr_races;       // releases in the cycle of a read merge into the entry
  int             wb_races;         // releases in the cycle of a forward from the entry

  // Stimulus
  full_req_t        pending [$];
  int          seq_next;
  int          outstanding;
  int          cycle_count;
  int          trace_cycles;
  logic [CYCLE_W-1:0] last_trace_cycle;
  int          errors;
  int          commits;
  int          parks;
  int          outcome_count [outcome_e];
  install_req_t install_payload;
  bit          injected_ue;
  int          expect_err_set;
  int          expect_err_way;
  err_kind_e   expect_err_kind;
  typedef struct {
    int        set;
    int        way;
    err_kind_e kind;
  } err_expect_t;
  err_expect_t expect_errs [$];   // when not empty, the events expected in order
  int          err_seen;
  int          err_pulses;     // events in any cycle, with or without a commit
  op_e         err_op;         // op of the commit that carried the last event

  // T4 launch: the launch seen in the cycle before, the launches of earlier cycles that
  // committed nothing, and the launch the model wants for the commit being checked
  data_launch_t launch_last;
  bit          launch_gate_last;  // the cycle before it committed a data op
  data_launch_t launch_held [$];
  data_launch_t launch_want;
  int          launch_commits;    // commits of ops launched in some T4 cycle
  int          launch_hits;       // of them, read hits
  int          launch_stalled;    // launches in T4 cycles that did not commit
  int          ahead_cycles;      // cycles with the read-ahead flag high
  int          ahead_launches;    // launches with the flag high in one of the three cycles before
  bit [2:0]    ahead_last;
  int          launch_beats [BEATS];

  // KEPT WRITE-BACK ENTRY
  // The model keeps a release as the tag pipeline must: for a flush step that found no entry
  // (with keep_mode set), else for the tag pipeline's candidate parked miss, in turns when both
  // wait. Only the owner may take the entry at T4, the flush step marked at issue or the
  // parked op. A release is offered in its own cycle and is free or kept from the next.
  bit          keep_mode;
  bit          keep_on;
  int          keep_index;
  bit          keep_flush;
  int          keep_key;          // model key of the parked owner
  int          keep_entry;        // its replay entry, as the tag pipeline names it
  bit          keep_last_flush;
  bit          keep_returned;     // the owner gave the entry back in this cycle
  bit          expect_grant_flush;  // a keep went to the flush step in the last cycle
  bit          flush_waiting;     // a flush step found no entry and waits
  int          flush_wait_set;
  bit          keeper_queued;     // the waiting step is queued again, as owner
  bit          keeper_inflight;
  int          keep_waiter_key;   // parked op that waits for an entry, -1 for none
  int          keep_waiter_entry;
  bit          wb_release_now [WBS];  // released at the next cycle, also under wb_hold
  int          keeps_flush;
  int          keeps_replay;
  int          keeps_taken;
  int          keeps_returned;

  // Landed ops issued, per landing
  int          landed_req;
  int          landed_install;
  int          landed_rcw;
  int          landed_maint;

  // Directed-test observations
  int          hit_commits_window;
  int          window_start;
  int          window_end;

  function automatic void fail(string text);
    errors++;
    $display("%0d: ERROR %s", cycle_count, text);
  endfunction

  function automatic bit [1:0] view_of(int set, int part);
    return (set < walk_pointer) ? view_cur[part] : view_prev[part];
  endfunction

  // Dead: decay on and armed for the owner, and (view - stamp) mod 4 = 3
  function automatic bit model_dead(int set, int way, int version);
    model_tag_t entry;
    entry = model_tags[set][way];
    if (!HasStamp || !entry.valid) return 1'b0;
    if (!decay_history[version][entry.part] || !armed_history[version][entry.part]) return 1'b0;
    return 2'(view_of(set, entry.part) - entry.stamp) == 2'd3;
  endfunction

  function automatic int key_of(full_req_t request);
    return int'({request.rb_slot, request.wr_slot});
  endfunction

  function automatic int set_index(line_addr_t line);
    return int'(set_of(line, SliceBits));
  endfunction

  function automatic line_addr_t make_line(int set, int tag);
    return line_of(SLICE_W'(SliceIndex), SET_W'(set), MAX_TAG_W'(tag), SliceBits);
  endfunction

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  // PLRU, written as a walk over way ranges
  function automatic int model_plru_victim(bit [15:0] candidates, bit [14:0] bits);
    int low, high, node, middle;
    bit lower_any, upper_any, go_upper;
    low = 0;
    high = 16;
    node = 0;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      lower_any = 1'b0;
      upper_any = 1'b0;
      for (int way = low; way < middle; way++) lower_any |= candidates[way];
      for (int way = middle; way < high; way++) upper_any |= candidates[way];
      if (!lower_any) go_upper = 1'b1;
      else if (!upper_any) go_upper = 1'b0;
      else go_upper = bits[node];
      if (go_upper) begin
        low = middle;
        node = 2 * node + 2;
      end else begin
        high = middle;
        node = 2 * node + 1;
      end
    end
    return low;
  endfunction

  function automatic bit [14:0] model_plru_touch(bit [14:0] bits, int way);
    int low, high, node, middle;
    low = 0;
    high = 16;
    node = 0;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      if (way >= middle) begin
        bits[node] = 1'b0;
        low = middle;
        node = 2 * node + 2;
      end else begin
        bits[node] = 1'b1;
        high = middle;
        node = 2 * node + 1;
      end
    end
    return bits;
  endfunction

  function automatic bit [15:0] fill_pending_of(int set);
    bit [15:0] ways;
    ways = '0;
    for (int index = 0; index < MSHRS; index++) begin
      if (model_mshr[index].busy && !model_mshr[index].closed && model_mshr[index].allocating &&
          model_mshr[index].set == set) begin
        ways[model_mshr[index].way] = 1'b1;
      end
    end
    return ways;
  endfunction

  function automatic int open_mshr(line_addr_t line);
    for (int index = 0; index < MSHRS; index++) begin
      if (model_mshr[index].busy && !model_mshr[index].closed && model_mshr[index].line == line) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic int busy_wb(line_addr_t line);
    for (int index = 0; index < WBS; index++) begin
      if (model_wb[index].busy && model_wb[index].line == line) return index;
    end
    return -1;
  endfunction

  function automatic int hit_way(line_addr_t line);
    int set;
    set = set_index(line);
    for (int way = 0; way < WAYS; way++) begin
      if (model_tags[set][way].valid && model_tags[set][way].line == line) return way;
    end
    return -1;
  endfunction

  function automatic bit older_parked(model_op_t op);
    foreach (model_ops[key]) begin
      if (model_ops[key].parked && model_ops[key].seq < op.seq &&
          model_ops[key].req.line == op.req.line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit reservation_live(full_req_t request);
    foreach (model_resv[index]) begin
      if (model_resv[index].valid && model_resv[index].port == request.port &&
          model_resv[index].id == request.id && model_resv[index].line == request.line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // EXPECTED DECISION
  typedef struct {
    outcome_e outcome;
    int       way;
    bit       evict;
    bit       dirty_victim;
    line_addr_t victim_line;
    int       victim_part;
    int       mshr;
    int       wb;
  } expect_t;

  function automatic expect_t expected(model_op_t op, int version);
    expect_t    result;
    int         set;
    int         mshr;
    int         wb;
    int         way;
    bit [15:0]  mask;
    bit [15:0]  candidates;
    bit [15:0]  invalid;
    bit         allocate;
    bit         is_read;
    bit         excl_fail;
    result = '{outcome: OUT_PARK, way: -1, evict: 0, dirty_victim: 0, victim_line: '0,
               victim_part: 0, mshr: -1, wb: -1};
    set = set_index(op.req.line);
    is_read = !op.req.write;
    excl_fail = op.req.write && op.req.excl && !reservation_live(op.req);
    mshr = open_mshr(op.req.line);
    wb = busy_wb(op.req.line);
    way = hit_way(op.req.line);

    if (older_parked(op)) return result;
    if (mshr >= 0) begin
      result.mshr = mshr;
      if (is_read) begin
        if (model_mshr[mshr].reads >= MSHR_TARGETS) return result;
        result.outcome = OUT_RD_MERGE;
        return result;
      end
      if (model_mshr[mshr].reads > 0 || model_mshr[mshr].noalloc) return result;
      result.outcome = excl_fail ? OUT_EXCL_FAIL : OUT_WR_MERGE;
      if (excl_fail) result.mshr = -1;
      return result;
    end
    if (wb >= 0) begin
      result.wb = wb;
      if (is_read && model_wb[wb].full) result.outcome = OUT_RD_FORWARD;
      return result;
    end
    if (way >= 0) begin
      result.way = way;
      if (is_read) result.outcome = OUT_RD_HIT;
      else result.outcome = excl_fail ? OUT_EXCL_FAIL : OUT_WR_HIT;
      if (result.outcome == OUT_EXCL_FAIL) result.way = -1;
      return result;
    end

    // Miss
    if (!mask_history.exists(version)) begin
      fail($sformatf("table version %0d was never driven", version));
      return result;
    end
    mask = mask_history[version][op.req.part];
    allocate = (op.req.hint != HINT_NOALLOC) && (mask != 0);
    if (!is_read && excl_fail) begin
      result.outcome = OUT_EXCL_FAIL;
      return result;
    end
    if (!allocate) begin
      if (is_read && decide_mshr_free_valid) begin
        result.outcome = OUT_RD_MISS_NOALLOC;
        result.mshr = decide_mshr_free_index;
      end else if (!is_read && decide_wb_free_valid) begin
        result.outcome = OUT_WR_AROUND;
        result.wb = decide_wb_free_index;
      end
      return result;
    end
    candidates = mask & ~fill_pending_of(set);
    if (candidates == 0) return result;
    invalid = '0;
    for (int index = 0; index < WAYS; index++) begin
      invalid[index] = candidates[index] && !model_tags[set][index].valid;
    end
    result.way = -1;
    for (int index = WAYS - 1; index >= 0; index--) begin
      if (invalid[index]) result.way = index;
    end
    if (result.way < 0) begin
      for (int index = WAYS - 1; index >= 0; index--) begin
        if (candidates[index] && model_dead(set, index, version)) result.way = index;
      end
    end
    if (result.way < 0) result.way = model_plru_victim(candidates, model_plru[set]);
    if ((is_read || !op.req.full_line) && !decide_mshr_free_valid) begin
      result.way = -1;
      return result;
    end
    if (model_tags[set][result.way].valid && model_tags[set][result.way].dirty &&
        !decide_wb_free_valid) begin
      result.way = -1;
      return result;
    end
    result.evict = model_tags[set][result.way].valid;
    result.dirty_victim = result.evict && model_tags[set][result.way].dirty;
    result.victim_line = model_tags[set][result.way].line;
    result.victim_part = model_tags[set][result.way].part;
    if (result.dirty_victim) result.wb = decide_wb_free_index;
    if (is_read) begin
      result.outcome = OUT_RD_MISS;
      result.mshr = decide_mshr_free_index;
    end else if (op.req.full_line) begin
      result.outcome = OUT_WR_MISS_FULL;
    end else begin
      result.outcome = OUT_WR_MISS_PARTIAL;
      result.mshr = decide_mshr_free_index;
    end
    return result;
  endfunction

  // MODEL UPDATES
  function automatic void allocate_mshr(int index, line_addr_t line, int way, bit noalloc,
                                        int reads, bit dirty);
    if (model_mshr[index].busy) fail($sformatf("MSHR %0d allocated while busy", index));
    model_mshr[index] = '{
      busy: 1,
      closed: 0,
      allocating: !noalloc,
      noalloc: noalloc,
      line: line,
      set: set_index(line),
      way: way,
      reads: reads,
      dirty: dirty,
      error: ($urandom % 100) < error_percent,
      fill_at: cycle_count + rand_range(fill_min, fill_max),
      retire_at: 0,
      install_sent: 0
    };
  endfunction

  function automatic void allocate_wb(int index, line_addr_t line, bit victim);
    if (model_wb[index].busy) fail($sformatf("write-back entry %0d allocated while busy", index));
    model_wb[index] = '{
      busy: 1,
      full: 0,
      victim: victim,
      line: line,
      full_at: cycle_count + rand_range(wb_full_min, wb_full_max),
      free_at: cycle_count + wb_full_max + rand_range(wb_free_min, wb_free_max)
    };
  endfunction

  function automatic void reserve(full_req_t request);
    int target;
    int oldest;
    target = -1;
    foreach (model_resv[index]) begin
      if (model_resv[index].valid && model_resv[index].port == request.port &&
          model_resv[index].id == request.id)
        target = index;
    end
    if (target < 0) begin
      foreach (model_resv[index]) if (!model_resv[index].valid && target < 0) target = index;
    end
    if (target < 0) begin
      oldest = 0;
      foreach (model_resv[index]) begin
        if (model_resv[index].stamp < model_resv[oldest].stamp) oldest = index;
      end
      target = oldest;
    end
    resv_clock++;
    model_resv[target] = '{
      valid: 1,
      port: request.port,
      id: request.id,
      line: request.line,
      stamp: resv_clock
    };
  endfunction

  function automatic void clear_reservations(line_addr_t line);
    foreach (model_resv[index]) if (model_resv[index].line == line) model_resv[index].valid = 0;
  endfunction

  function automatic void check_events(commit_t observed, bit install_event, bit remove_event,
                                       int remove_part, bit hit_event, bit miss_event);
    if (occ_evt.install !== install_event || occ_evt.remove !== remove_event ||
        occ_evt.rd_hit !== hit_event || occ_evt.rd_miss !== miss_event) begin
      fail($sformatf(
           "events %b%b%b%b, expected %b%b%b%b for %s",
           occ_evt.install,
           occ_evt.remove,
           occ_evt.rd_hit,
           occ_evt.rd_miss,
           install_event,
           remove_event,
           hit_event,
           miss_event,
           observed.outcome.name()
           ));
    end
    if (install_event && occ_evt.install_part != observed.part) fail("install event partition");
    if (remove_event && int'(occ_evt.remove_part) != remove_part) fail("removal event partition");
    if (hit_event && occ_evt.rd_hit_part != observed.part) fail("hit event partition");
    if (miss_event && occ_evt.rd_miss_part != observed.part) fail("miss event partition");
  endfunction

  function automatic void check_request(commit_t observed);
    int        key;
    model_op_t op;
    expect_t   want;
    bit        write_outcome;
    bit        excl_ok;
    int        set;
    int        version;
    bit        owner;
    key = int'({observed.rb_slot, observed.wr_slot});
    if (!model_ops.exists(key)) begin
      fail($sformatf("commit of unknown op key %0d", key));
      return;
    end
    op = model_ops[key];
    if (observed.line != op.req.line || observed.port != op.req.port || observed.id != op.req.id ||
        (observed.op == OP_WRITE) != op.req.write) begin
      fail($sformatf("commit fields differ from request seq %0d", op.seq));
    end
    version = int'(trace.tbl_version);

    // An op parked on an MSHR replays only once that MSHR is released. A release seen
    // between its lookup and its park wakes it at once, hence the few cycles of margin.
    if (op.parked && op.wait_mshr >= 0 && mshr_freed_at[op.wait_mshr] < op.last_issue - ParkWakeMargin) begin
      fail(
        $sformatf(
        "seq %0d replayed before MSHR %0d, which it parked on, was released", op.seq, op.wait_mshr
        ));
    end
    // The owner of the kept entry sees it, every other op only the free list.
    owner = decide_keep_on && !decide_keep_flush && decide_keep_key == key;
    if (owner) begin
      decide_wb_free_valid = 1'b1;
      decide_wb_free_index = decide_keep_index;
    end
    want = expected(op, version);
    set = set_index(op.req.line);
    check_keep_end(owner, observed, want.wb);

    // A non-exclusive read whose line is in the tags is launched, whatever it then decides.
    if (!op.req.write && !op.req.excl && hit_way(op.req.line) >= 0) begin
      launch_want = '{
        valid: 1'b1,
        set: SET_W'(set),
        way: WAY_W'(hit_way(op.req.line)),
        beat: op.req.crit_beat
      };
    end

    // A write-back released or completed after the lookup still parks the op.
    if (observed.outcome == OUT_PARK && want.outcome != OUT_PARK && wb_freed_at.exists(
        op.req.line
      ) && wb_freed_at[op.req.line] >= op.last_issue) begin
      want = '{
        outcome: OUT_PARK,
        way: -1,
        evict: 0,
        dirty_victim: 0,
        victim_line: '0,
        victim_part: 0,
        mshr: -1,
        wb: -1
      };
    end
    if (observed.outcome == OUT_PARK && want.outcome == OUT_RD_FORWARD &&
        wb_full_cycle[want.wb] >= op.last_issue) begin
      want.outcome = OUT_PARK;
    end

    if (observed.outcome != want.outcome) begin
      fail($sformatf(
           "seq %0d line %h set %0d: outcome %s, model %s",
           op.seq,
           op.req.line,
           set,
           observed.outcome.name(),
           want.outcome.name()
           ));
      return;
    end
    if (want.way >= 0 && int'(observed.way) != want.way) begin
      fail($sformatf(
           "seq %0d %s: way %0d, model %0d", op.seq, want.outcome.name(), observed.way, want.way));
    end
    if (want.mshr >= 0 && want.outcome != OUT_PARK && int'(observed.mshr) != want.mshr) begin
      fail($sformatf(
           "seq %0d %s: MSHR %0d, model %0d", op.seq, want.outcome.name(), observed.mshr, want.mshr
           ));
    end
    if (want.wb >= 0 && want.outcome != OUT_PARK && int'(observed.wb) != want.wb) begin
      fail(
        $sformatf(
        "seq %0d %s: write-back %0d, model %0d", op.seq, want.outcome.name(), observed.wb, want.wb
        ));
    end
    if (observed.victim != want.dirty_victim || trace.victim_valid != want.evict) begin
      fail($sformatf(
           "seq %0d %s: victim flags %b%b, model %b%b",
           op.seq,
           want.outcome.name(),
           trace.victim_valid,
           observed.victim,
           want.evict,
           want.dirty_victim
           ));
    end
    if (want.dirty_victim && observed.victim_line != want.victim_line) begin
      fail($sformatf(
           "seq %0d: victim line %h, model %h", op.seq, observed.victim_line, want.victim_line));
    end
    if (want.evict && int'(trace.victim_part) != want.victim_part) fail("trace victim partition");

    // Entries taken in the cycle after their release, and parks right behind a commit that
    // took the last free entry
    if (observed.outcome inside {OUT_RD_MISS, OUT_RD_MISS_NOALLOC, OUT_WR_MISS_PARTIAL}) begin
      if (mshr_freed_at[observed.mshr] == cycle_count - 2 && cycle_count > 2) mshr_reuses++;
      last_mshr_take = cycle_count;
    end
    if (observed.victim || observed.outcome == OUT_WR_AROUND) begin
      if (wb_freed_cycle[observed.wb] == cycle_count - 2) wb_reuses++;
      last_wb_take = cycle_count;
    end
    if (observed.outcome == OUT_PARK && !decide_mshr_free_valid &&
        last_mshr_take == cycle_count - 1) begin
      mshr_pair_parks++;
    end
    if (observed.outcome == OUT_PARK && !decide_wb_free_valid && last_wb_take == cycle_count - 1)
      wb_pair_parks++;

    // Order on a line and acknowledgements
    write_outcome = observed.outcome inside {OUT_WR_HIT, OUT_WR_MERGE, OUT_WR_MISS_FULL,
                                              OUT_WR_MISS_PARTIAL, OUT_WR_AROUND};
    excl_ok = op.req.excl && write_outcome;
    if (observed.outcome != OUT_PARK) begin
      if (line_last_seq.exists(op.req.line) && line_last_seq[op.req.line] > op.seq) begin
        fail($sformatf(
             "seq %0d committed after seq %0d on line %h",
             op.seq,
             line_last_seq[op.req.line],
             op.req.line
             ));
      end
      line_last_seq[op.req.line] = op.seq;
    end
    if (op.req.write && observed.outcome != OUT_PARK) begin
      if (!ack_valid || ack.slot != op.req.wr_slot || ack.port != op.req.port ||
          ack.resp != (excl_ok ? RESP_EXOKAY : RESP_OKAY)) begin
        fail($sformatf("seq %0d: write ack missing or wrong", op.seq));
      end
    end else if (ack_valid) begin
      fail($sformatf("seq %0d: ack without a committed write", op.seq));
    end

    check_events(
      observed, want.outcome inside {OUT_RD_MISS, OUT_WR_MISS_FULL, OUT_WR_MISS_PARTIAL},
      want.evict, want.victim_part, want.outcome == OUT_RD_HIT,
      want.outcome inside {OUT_RD_MISS, OUT_RD_MISS_NOALLOC, OUT_RD_MERGE, OUT_RD_FORWARD});

    if (want.evict && want.outcome != OUT_PARK && model_dead(set, want.way, version))
      dead_victims++;

    // Apply
    case (want.outcome)
      OUT_RD_HIT, OUT_WR_HIT: begin
        int owner;
        if (want.outcome == OUT_WR_HIT) model_tags[set][want.way].dirty = 1'b1;
        model_plru[set] = model_plru_touch(model_plru[set], want.way);
        owner = model_tags[set][want.way].part;
        if (HasStamp && decay_history[version][owner]) begin
          model_tags[set][want.way].stamp = view_of(set, owner);
        end
      end
      OUT_RD_MISS, OUT_WR_MISS_FULL, OUT_WR_MISS_PARTIAL: begin
        if (want.dirty_victim) allocate_wb(want.wb, want.victim_line, 1'b1);
        model_tags[set][want.way] = '{valid: 1, dirty: want.outcome != OUT_RD_MISS,
                                      part: op.req.part, line: op.req.line,
                                      stamp: HasStamp ? view_of(set, op.req.part) : 2'd0};
        model_plru[set] = model_plru_touch(model_plru[set], want.way);
        if (want.outcome == OUT_RD_MISS) allocate_mshr(want.mshr, op.req.line, want.way, 0, 1, 0);
        if (want.outcome == OUT_WR_MISS_PARTIAL) begin
          allocate_mshr(want.mshr, op.req.line, want.way, 0, 0, 1);
        end
      end
      OUT_RD_MISS_NOALLOC: allocate_mshr(want.mshr, op.req.line, 0, 1, 1, 0);
      OUT_WR_AROUND: allocate_wb(want.wb, op.req.line, 1'b0);
      OUT_RD_MERGE: model_mshr[want.mshr].reads++;
      OUT_WR_MERGE: begin
        model_mshr[want.mshr].dirty = 1'b1;
        model_tags[set][model_mshr[want.mshr].way].dirty = 1'b1;
      end
      default: ;
    endcase
    if (want.outcome inside {OUT_RD_HIT, OUT_WR_HIT, OUT_RD_MISS, OUT_WR_MISS_FULL,
                             OUT_WR_MISS_PARTIAL} &&
        trace.stamp != model_tags[set][want.way].stamp) begin
      fail($sformatf(
           "seq %0d %s: stamp %0d, model %0d",
           op.seq,
           want.outcome.name(),
           trace.stamp,
           model_tags[set][want.way].stamp
           ));
    end
    if (observed.outcome != OUT_PARK && op.req.excl && !op.req.write) reserve(op.req);
    if (write_outcome) clear_reservations(op.req.line);

    if (observed.outcome == OUT_PARK) begin
      parks++;
      model_ops[key].parked = 1'b1;
      model_ops[key].last_issue = cycle_count;
      model_ops[key].wait_mshr = (want.outcome == OUT_PARK) ? want.mshr : -1;
    end else begin
      if (op.req.write) wdb_busy[op.req.wdb_slot] = 1'b0;
      model_ops.delete(key);
      outstanding--;
    end
  endfunction

  function automatic void check_install(commit_t observed);
    int  index;
    int  set;
    bit  holds;
    index = int'(observed.mshr);
    set = int'(observed.set);
    if (!model_mshr[index].busy || model_mshr[index].closed || !model_mshr[index].install_sent) begin
      fail($sformatf("install commit for MSHR %0d that is not installing", index));
      return;
    end
    holds = model_tags[set][model_mshr[index].way].valid &&
            model_tags[set][model_mshr[index].way].line == model_mshr[index].line;
    if (model_mshr[index].error && !model_mshr[index].dirty) begin
      if (observed.outcome != OUT_INSTALL_DROP) fail("error fill was not dropped");
      check_events(observed, 0, holds, model_tags[set][model_mshr[index].way].part, 0, 0);
      model_tags[set][model_mshr[index].way].valid = 1'b0;
    end else begin
      if (observed.outcome != OUT_INSTALL)
        fail($sformatf("install outcome %s", observed.outcome.name()));
      check_events(observed, 0, 0, 0, 0, 0);
      model_tags[set][model_mshr[index].way] = '{
        valid: 1,
        dirty: model_mshr[index].dirty || model_tags[set][model_mshr[index].way].dirty,
        part: model_tags[set][model_mshr[index].way].part,
        line: model_mshr[index].line,
        stamp: holds ? model_tags[set][model_mshr[index].way].stamp : view_of(set, observed.part)
      };
    end
    if (int'(observed.way) != model_mshr[index].way) fail("install way");
    model_mshr[index].closed = 1'b1;
    model_mshr[index].retire_at = cycle_count + rand_range(retire_min, retire_max);
  endfunction

  // KEEP END CHECK
  // The owner's commit ends the keep, whether or not it took the entry. An entry it did not
  // take comes back and is offered again like a release.
  function automatic void check_keep_end(bit owner, commit_t observed, int want_wb);
    bit taken;
    if (dut.u_park.u_alloc.keep_end_q !== owner) begin
      fail($sformatf(
           "keep end %b at the commit of %s line %h, model %b",
           dut.u_park.u_alloc.keep_end_q,
           observed.outcome.name(),
           observed.line,
           owner
           ));
    end
    taken = owner && (observed.victim || observed.outcome == OUT_WR_AROUND) &&
            int'(observed.wb) == decide_keep_index;
    if (!owner && decide_keep_on && (observed.victim || observed.outcome == OUT_WR_AROUND) &&
        int'(observed.wb) == decide_keep_index) begin
      fail($sformatf(
           "%s line %h took write-back entry %0d kept for another op",
           observed.outcome.name(),
           observed.line,
           observed.wb
           ));
    end
    if (!owner) return;
    if (taken) keeps_taken++;
    else keeps_returned++;
    keep_on = 1'b0;
    keep_returned = !taken;
  endfunction

  // Oldest parked op of the model on a line
  function automatic int parked_key(line_addr_t line);
    int found;
    found = -1;
    foreach (model_ops[key]) begin
      if (model_ops[key].parked && model_ops[key].req.line == line &&
          (found < 0 || model_ops[key].seq < model_ops[found].seq)) begin
        found = key;
      end
    end
    return found;
  endfunction

  // The releases of a cycle, and a kept entry given back, go to a waiter if there is one: the
  // lowest of them, to the flush step and the parked miss in turns.
  function automatic void offer_keep(bit [WBS-1:0] offered);
    bit to_flush;
    bit flush_wants;
    int index;
    flush_wants = keep_mode && flush_waiting;
    if (keep_on || offered == '0 || !(flush_wants || keep_waiter_key >= 0)) return;
    index = 0;
    for (int entry = WBS - 1; entry >= 0; entry--) if (offered[entry]) index = entry;
    to_flush = flush_wants && (keep_waiter_key < 0 || !keep_last_flush);
    keep_on = 1'b1;
    keep_index = index;
    keep_flush = to_flush;
    keep_last_flush = to_flush;
    expect_grant_flush = to_flush;
    if (to_flush) begin
      keeps_flush++;
      flush_waiting = 1'b0;
      keeper_queued = 1'b1;
      maint_queue.push_front('{op: OP_FLUSH, set: SET_W'(flush_wait_set), default: '0});
    end else begin
      keeps_replay++;
      keep_key = keep_waiter_key;
      keep_entry = keep_waiter_entry;
    end
  endfunction

  // T4 LAUNCH CHECK
  // Every T4 cycle of an op belongs to the op that commits next, so the launch of the commit
  // cycle must be exactly the model's, and every launch of an earlier cycle must match it.
  // No launch follows a commit that gave the data unit an op, as the data unit decodes it,
  // unless that op is only a rewrite or a scrub, which a launched read may pass.
  function automatic bit data_op_of(commit_t record);
    return record.valid && (record.victim ||
                            (record.outcome inside {OUT_RD_HIT, OUT_WR_HIT, OUT_WR_MISS_FULL,
                                                    OUT_WR_MISS_PARTIAL, OUT_WR_MERGE,
                                                    OUT_WR_AROUND, OUT_EXCL_FAIL, OUT_INSTALL}));
  endfunction

  function automatic bit same_launch(data_launch_t seen, data_launch_t want);
    return (seen.valid === want.valid) && (!want.valid || seen === want);
  endfunction

  function automatic void check_launch(commit_t observed);
    string name;
    bit    launched;
    name = (observed.op inside {OP_READ, OP_WRITE}) ? observed.outcome.name() : observed.op.name();
    if (!same_launch(launch_last, launch_gate_last ? '0 : launch_want)) begin
      fail($sformatf(
           "launch %b set %0d way %0d beat %0d at the commit of %s line %h, model %b set %0d way %0d beat %0d",
           launch_last.valid,
           launch_last.set,
           launch_last.way,
           launch_last.beat,
           name,
           observed.line,
           launch_want.valid,
           launch_want.set,
           launch_want.way,
           launch_want.beat
           ));
    end
    foreach (launch_held[index]) begin
      if (!same_launch(launch_held[index], launch_want)) begin
        fail(
          $sformatf(
          "launch in a stalled T4 cycle of %s line %h differs from the model", name, observed.line
          ));
      end
    end
    launched = launch_last.valid || launch_held.size() != 0;
    launch_stalled += launch_held.size();
    launch_held.delete();
    if (launched) launch_commits++;
    if (launched && observed.outcome == OUT_RD_HIT) begin
      launch_hits++;
      launch_beats[launch_want.beat]++;
    end
  endfunction

  // COMMIT CHECK
  function automatic void check_commit();
    if (trace.valid !== commit.valid) fail("trace and commit disagree");
    if (!commit.valid) begin
      if (ack_valid) fail("ack without commit");
      if (launch_last.valid) launch_held.push_back(launch_last);
      if (dut.u_park.u_alloc.keep_end_q) fail("keep end without a commit");
      return;
    end
    launch_want = '0;
    if (!(commit.op inside {OP_READ, OP_WRITE, OP_FLUSH}) && dut.u_park.u_alloc.keep_end_q) begin
      fail($sformatf("keep end at the commit of %s", commit.op.name()));
    end
    commits++;
    outcome_count[commit.outcome]++;
    if (trace.outcome != commit.outcome || trace.line != commit.line || trace.way != commit.way ||
        trace.op != commit.op || trace.slice != SLICE_W'(SliceIndex)) begin
      fail("trace fields differ from commit");
    end
    if (trace_cycles != 0 && trace.cycle <= last_trace_cycle) fail("trace cycle stamp not rising");
    last_trace_cycle = trace.cycle;
    trace_cycles++;
    if (err_evt.valid) begin
      err_seen++;
      err_op = commit.op;
      $display("%0d: tag error %s set %0d way %0d syndrome %h", cycle_count, err_evt.kind.name(),
               err_evt.set, err_evt.way, err_evt.syndrome);
      if (!injected_ue && err_evt.kind != ERR_TAG_CE) fail("unexpected tag error event");
      if (expect_errs.size() != 0) begin
        expect_err_set = expect_errs[0].set;
        expect_err_way = expect_errs[0].way;
        expect_err_kind = expect_errs[0].kind;
        void'(expect_errs.pop_front());
      end
      if (int'(err_evt.set) != expect_err_set || int'(err_evt.way) != expect_err_way ||
          err_evt.kind != expect_err_kind) begin
        fail($sformatf(
             "error event set %0d way %0d kind %s", err_evt.set, err_evt.way, err_evt.kind.name()));
      end
      if (occ_evt.inexact != (err_evt.kind == ERR_TAG_UE)) fail("inexact pulse");
    end else if (occ_evt.inexact) begin
      fail("inexact pulse without an error");
    end
    check_tables_read();
    case (commit.op)
      OP_READ, OP_WRITE: check_request(commit);
      OP_INSTALL: check_install(commit);
      OP_INIT: begin
        if (commit.outcome != OUT_INIT) fail("init outcome");
        void'(next_maint(OP_INIT, commit.set));
        init_commits++;
        if (init_commits == SETS) init_done_at = cycle_count + 8;
      end
      OP_WALK: check_walk(commit);
      OP_FLUSH: check_flush(commit);
      OP_RCW: check_rcw(commit);
      default: fail($sformatf("unexpected op %s", commit.op.name()));
    endcase
    check_launch(commit);
  endfunction

  function automatic void check_tables_read();
    int version;
    version = int'(trace.tbl_version);
    if (!epoch_history.exists(version)) return;
    for (int part = 0; part < PARTS; part++) begin
      if (trace.epochs[part] != (HasStamp ? epoch_history[version][part] : 2'd0) ||
          trace.armed[part] != (HasStamp ? armed_history[version][part] : 1'b0)) begin
        fail($sformatf("trace epochs or armed flags of partition %0d", part));
      end
    end
  endfunction

  function automatic maint_op_t next_maint(op_e op, logic [SET_W-1:0] set);
    maint_op_t step;
    if (maint_issued.size() == 0) begin
      fail($sformatf("%s commit with no step issued", op.name()));
      return '0;
    end
    step = maint_issued.pop_front();
    if (step.op != op || step.set != set) begin
      fail($sformatf(
           "%s commit on set %0d, oldest step is %s on set %0d",
           op.name(),
           set,
           step.op.name(),
           step.set
           ));
    end
    return step;
  endfunction

  function automatic line_addr_t model_line(int set, int way);
    return model_tags[set][way].line;
  endfunction

  // WALK STEP
  // For set 0 the pass starts first, so its restamp already compares the new pair.
  function automatic void check_walk(commit_t observed);
    maint_op_t step;
    int        set;
    int        version;
    bit        scrub;
    bit [15:0] pending;
    set = int'(observed.set);
    version = int'(trace.tbl_version);
    step = next_maint(OP_WALK, observed.set);
    if (observed.outcome != OUT_WALK) fail($sformatf("walk outcome %s", observed.outcome.name()));
    check_events(observed, 0, 0, 0, 0, 0);
    if (ack_valid) fail("walk step acknowledged a write");
    if (HasStamp) begin
      if (set == 0) begin
        walk_zero_commits++;
        view_prev = view_cur;
        foreach (view_cur[part]) view_cur[part] = epoch_history[version][part];
      end
      walk_pointer = set + 1;
      for (int way = 0; way < WAYS; way++) begin
        int owner;
        owner = model_tags[set][way].part;
        if (model_tags[set][way].valid && view_cur[owner] != view_prev[owner] &&
            2'(view_prev[owner] - model_tags[set][way].stamp) == 2'd3) begin
          model_tags[set][way].stamp++;
          walk_restamps++;
        end
      end
    end
    pending = fill_pending_of(set);
    scrub = step.scrub && model_tags[set][step.scrub_way].valid && !pending[step.scrub_way];
    if (observed.scrub != scrub || trace.scrub != scrub) begin
      fail($sformatf(
           "walk of set %0d way %0d: scrub %b, model %b", set, step.scrub_way, observed.scrub, scrub
           ));
    end
    if (scrub && (observed.way != step.scrub_way || observed.line != model_line(
        set, step.scrub_way
      ))) begin
      fail($sformatf("walk of set %0d: scrub way %0d line %h", set, observed.way, observed.line));
    end
    if (observed.again) fail("walk step with again set");
    if (observed.scrub) walk_scrubs++;
  endfunction

  // REWRITE
  function automatic void check_rcw(commit_t observed);
    rcw_req_t request;
    int       set;
    int       way;
    bit       holds;
    outcome_e outcome;
    if (rcw_issued.size() == 0) begin
      fail("rewrite commit with none issued");
      return;
    end
    request = rcw_issued.pop_front();
    set = int'(request.set);
    way = int'(request.way);
    holds = model_tags[set][way].valid && model_tags[set][way].line == request.line;
    outcome = holds ? OUT_RCW : OUT_SKIP;
    if (!holds) rcw_skips++;
    if (observed.outcome != outcome) begin
      fail($sformatf(
           "rewrite of line %h way %0d: %s, model %s",
           request.line,
           way,
           observed.outcome.name(),
           outcome.name()
           ));
    end
    if (observed.set != request.set || observed.way != request.way ||
        observed.line != request.line) begin
      fail($sformatf(
           "rewrite of line %h way %0d committed as line %h set %0d way %0d",
           request.line,
           way,
           observed.line,
           observed.set,
           observed.way
           ));
    end
    if (ack_valid) fail("rewrite acknowledged a write");
    if (observed.victim || trace.victim_valid || observed.again || observed.scrub) begin
      fail("rewrite with victim, again or scrub set");
    end
    if (trace.stamp != (holds ? model_tags[set][way].stamp : 2'd0)) begin
      fail($sformatf("rewrite of line %h: stamp %0d", request.line, trace.stamp));
    end
    check_events(observed, 0, 0, 0, 0, 0);
  endfunction

  // FLUSH STEP
  function automatic bit flush_selects(int set, int way);
    model_tag_t entry;
    longint     line;
    entry = model_tags[set][way];
    line = longint'(entry.line);
    case (flush_sel.sel)
      SEL_PART:  return entry.part == flush_sel.part;
      SEL_RANGE: return line >= longint'(flush_sel.base) &&
                        line < longint'(flush_sel.base) + longint'(flush_sel.lines);
      SEL_WAY:   return flush_sel.ways[way];
      default:   return 1'b0;
    endcase
  endfunction

  function automatic bit [15:0] flush_matches(int set);
    bit [15:0] matching;
    bit [15:0] pending;
    pending = fill_pending_of(set);
    matching = '0;
    for (int way = 0; way < WAYS; way++) begin
      matching[way] = model_tags[set][way].valid && !pending[way] && flush_selects(set, way) &&
        (model_tags[set][way].dirty || flush_sel.op != FLUSH_CLEAN);
    end
    return matching;
  endfunction

  function automatic void check_flush(commit_t observed);
    maint_op_t step;
    int        set;
    int        way;
    bit [15:0] matching;
    bit        write_back;
    bit        again;
    bit        owner;
    outcome_e  outcome;
    set = int'(observed.set);
    step = next_maint(OP_FLUSH, observed.set);
    flush_steps++;
    owner = decide_keep_on && decide_keep_flush && keeper_inflight && set == flush_wait_set;
    if (owner) begin
      keeper_inflight = 1'b0;
      decide_wb_free_valid = 1'b1;
      decide_wb_free_index = decide_keep_index;
    end
    check_keep_end(owner, observed, decide_wb_free_index);
    matching = flush_matches(set);
    way = -1;
    for (int index = WAYS - 1; index >= 0; index--) if (matching[index]) way = index;
    write_back = way >= 0 && model_tags[set][way].dirty && flush_sel.op != FLUSH_INV;
    again = 1'b0;
    if (way < 0) begin
      outcome = OUT_SKIP;
    end else if (write_back && !decide_wb_free_valid) begin
      outcome = OUT_SKIP;
      again = 1'b1;
    end else begin
      outcome = (flush_sel.op == FLUSH_CLEAN) ? OUT_FLUSH_CLEAN : OUT_FLUSH_INV;
      again = $countones(matching) > 1;
    end
    if (observed.outcome != outcome || observed.again != again || trace.again != again) begin
      fail($sformatf(
           "flush of set %0d: %s again %b, model %s again %b",
           set,
           observed.outcome.name(),
           observed.again,
           outcome.name(),
           again
           ));
      return;
    end
    if (ack_valid) fail("flush step acknowledged a write");
    if (observed.scrub) fail("flush step with scrub set");
    if (outcome == OUT_SKIP) begin
      check_events(observed, 0, 0, 0, 0, 0);
      if (observed.victim) fail("skipped flush step wrote back");
    end else begin
      if (int'(observed.way) != way || observed.line != model_line(
          set, way
        ) || observed.victim_line != model_line(
          set, way
        ) || int'(observed.part) != int'(model_tags[set][way].part)) begin
        fail($sformatf(
             "flush of set %0d: way %0d line %h, model way %0d line %h",
             set,
             observed.way,
             observed.line,
             way,
             model_line(
               set, way
             )
             ));
      end
      if (observed.victim != write_back)
        fail($sformatf("flush of set %0d: write-back %b", set, observed.victim));
      if (write_back && int'(observed.wb) != decide_wb_free_index) begin
        fail($sformatf(
             "flush of set %0d: write-back entry %0d, model %0d",
             set,
             observed.wb,
             decide_wb_free_index
             ));
      end
      check_events(observed, 0, outcome == OUT_FLUSH_INV, model_tags[set][way].part, 0, 0);
      if (write_back) allocate_wb(decide_wb_free_index, model_line(set, way), 1'b1);
      if (outcome == OUT_FLUSH_CLEAN) model_tags[set][way].dirty = 1'b0;
      else model_tags[set][way].valid = 1'b0;
    end
    if (again) flush_again++;
    if (keep_mode && outcome == OUT_SKIP && again && !flush_waiting && !keeper_queued &&
        !keeper_inflight) begin
      flush_waiting  = 1'b1;
      flush_wait_set = set;
    end else if (again && flush_revisit) begin
      maint_queue.push_back(step);
    end
  endfunction

  // AGENTS
  // A release sent in the cycle that commit_o carries a read merge into the entry or a forward
  // from it was decided before the unit saw that commit. The entry then stays valid, serves
  // the read and is released again later. Its line no longer matches for a merge or forward.
  function automatic bit mshr_merged(int index);
    return commit.valid && commit.outcome == OUT_RD_MERGE && int'(commit.mshr) == index;
  endfunction

  function automatic bit wb_forwarded(int index);
    return commit.valid && commit.outcome == OUT_RD_FORWARD && int'(commit.wb) == index &&
           model_wb[index].busy;
  endfunction

  function automatic void race_mshr(int index);
    model_mshr[index].closed = 1'b1;
    model_mshr[index].retire_at = cycle_count + 1 + rand_range(retire_min, retire_max);
    mshr_races++;
  endfunction

  function automatic void race_wb(int index);
    model_wb[index].full = 1'b0;
    model_wb[index].full_at = cycle_count + wb_free_max + 100;
    model_wb[index].free_at = cycle_count + 1 + rand_range(wb_free_min, wb_free_max);
    wb_races++;
  endfunction

  function automatic void release_entries();
    bit [WBS-1:0] offered;
    bit [WBS-1:0] wb_raced;
    bit           forced;
    mshr_freed = '0;
    wb_freed = '0;
    for (int index = 0; index < MSHRS; index++) begin
      if (!model_mshr[index].busy || mshr_hold) continue;
      if ((model_mshr[index].closed || model_mshr[index].noalloc) &&
          model_mshr[index].retire_at != 0 && cycle_count >= model_mshr[index].retire_at) begin
        mshr_freed[index] = 1'b1;
        mshr_freed_at[index] = cycle_count;
        if (mshr_merged(index)) race_mshr(index);
        else model_mshr[index].busy = 1'b0;
      end
    end
    if (race_percent > 0 && commit.valid && commit.outcome == OUT_RD_MERGE &&
        model_mshr[commit.mshr].busy &&
        model_mshr[commit.mshr].noalloc && !mshr_freed[commit.mshr] && !mshr_hold &&
        ($urandom % 100) < race_percent) begin
      mshr_freed[commit.mshr] = 1'b1;
      mshr_freed_at[commit.mshr] = cycle_count;
      race_mshr(int'(commit.mshr));
    end
    for (int index = 0; index < MSHRS; index++) begin
      if (model_mshr[index].busy && model_mshr[index].noalloc && model_mshr[index].retire_at == 0 &&
          cycle_count >= model_mshr[index].fill_at) begin
        model_mshr[index].retire_at = cycle_count + rand_range(retire_min, retire_max);
      end
    end
    wb_raced = '0;
    for (int index = 0; index < WBS; index++) begin
      if (!model_wb[index].busy) continue;
      if (model_wb[index].victim && !model_wb[index].full && cycle_count >= model_wb[index].full_at) begin
        model_wb[index].full = 1'b1;
        wb_full_cycle[index] = cycle_count;
      end
      if ((cycle_count >= model_wb[index].free_at && !wb_hold) || wb_release_now[index]) begin
        wb_freed[index] = 1'b1;
        wb_freed_at[model_wb[index].line] = cycle_count;
        if (wb_forwarded(index)) begin
          wb_raced[index] = 1'b1;
          race_wb(index);
        end else begin
          model_wb[index].busy = 1'b0;
          wb_freed_cycle[index] = cycle_count;
          wb_release_now[index] = 1'b0;
        end
      end
    end
    forced = race_percent > 0 && ($urandom % 100) < race_percent;
    if (forced && wb_forwarded(int'(commit.wb)) && !wb_freed[commit.wb] && !wb_hold) begin
      wb_freed[commit.wb] = 1'b1;
      wb_raced[commit.wb] = 1'b1;
      wb_freed_at[model_wb[commit.wb].line] = cycle_count;
      race_wb(int'(commit.wb));
    end
    // The tag pipeline's candidate parked miss, named by the model's key
    keep_waiter_key = -1;
    if (dut.u_park.keep_replay_valid) begin
      keep_waiter_entry = int'(dut.u_park.keep_replay_entry);
      keep_waiter_key = parked_key(dut.u_park.u_replay.line_q[dut.u_park.keep_replay_entry]);
      if (keep_waiter_key < 0) begin
        fail($sformatf(
             "keep candidate on line %h, which the model has not parked",
             dut.u_park.u_replay.line_q[dut.u_park.keep_replay_entry]
             ));
      end
    end
    flush_wait = keep_mode && flush_waiting;
    offered = wb_freed & ~wb_raced;
    if (keep_returned) offered[keep_index] = 1'b1;
    keep_returned = 1'b0;
    expect_grant_flush = 1'b0;
    offer_keep(offered);
  endfunction

  // FREE VECTORS
  // The tag pipeline's vectors hold the releases up to the last cycle and the allocations of
  // the commits up to the last cycle, which the model has applied by now. Entries past the
  // test's limits are taken out of the DUT's vectors by the back door.
  function automatic void drive_free_lists();
    drive_mshr_free_valid = 1'b0;
    drive_mshr_free_index = 0;
    drive_wb_free_valid = 1'b0;
    drive_wb_free_index = 0;
    for (int index = MSHRS - 1; index >= 0; index--) begin
      if (model_mshr[index].busy) continue;
      if (index >= mshr_limit) begin
        if (!mshr_hidden[index]) dut.u_park.u_alloc.mshr_free_q[index] = 1'b0;
        mshr_hidden[index] = 1'b1;
        continue;
      end
      if (mshr_hidden[index]) dut.u_park.u_alloc.mshr_free_q[index] = 1'b1;
      mshr_hidden[index]    = 1'b0;
      drive_mshr_free_valid = 1'b1;
      drive_mshr_free_index = index;
    end
    for (int index = WBS - 1; index >= 0; index--) begin
      if (model_wb[index].busy || (keep_on && keep_index == index) ||
          (keep_returned && keep_index == index)) begin
        continue;
      end
      if (index >= wb_limit) begin
        if (!wb_hidden[index]) dut.u_park.u_alloc.wb_free_q[index] = 1'b0;
        wb_hidden[index] = 1'b1;
        continue;
      end
      if (wb_hidden[index]) dut.u_park.u_alloc.wb_free_q[index] = 1'b1;
      wb_hidden[index]    = 1'b0;
      drive_wb_free_valid = 1'b1;
      drive_wb_free_index = index;
    end
    drive_keep_on    = keep_on;
    drive_keep_index = keep_index;
    drive_keep_flush = keep_flush;
    drive_keep_key   = keep_key;
  endfunction

  // CAMS
  // The CAMs register their answer to the lookup of the op in T1. An answer leaves out the
  // commit on commit_o in its lookup cycle and the entries released in that cycle.
  function automatic void lookup_cams();
    int mshr;
    int wb;
    mshr = open_mshr(lookup_line);
    wb = busy_wb(lookup_line);
    mshr_cam_next = '0;
    wb_cam_next = '0;
    if (mshr >= 0) begin
      mshr_cam_next.hit = 1'b1;
      mshr_cam_next.index = MSHR_W'(mshr);
      mshr_cam_next.has_reads = model_mshr[mshr].reads > 0;
      mshr_cam_next.targets_full = model_mshr[mshr].reads >= MSHR_TARGETS;
      mshr_cam_next.noalloc = model_mshr[mshr].noalloc;
    end
    mshr_cam_next.fill_pending = WAYS'(fill_pending_of(int'(lookup_set)));
    if (wb >= 0) begin
      wb_cam_next.hit = 1'b1;
      wb_cam_next.index = WB_W'(wb);
      wb_cam_next.full_line = model_wb[wb].full;
    end
  endfunction

  function automatic void drop_released_hits();
    if (mshr_cam_next.hit && mshr_freed[mshr_cam_next.index]) begin
      mshr_cam_next.hit = 1'b0;
      mshr_cam_next.index = '0;
      mshr_cam_next.has_reads = 1'b0;
      mshr_cam_next.targets_full = 1'b0;
      mshr_cam_next.noalloc = 1'b0;
    end
    if (wb_cam_next.hit && wb_freed[wb_cam_next.index]) wb_cam_next = '0;
  endfunction

  function automatic void drive_install();
    install_valid = 1'b0;
    install = '0;
    for (int index = 0; index < MSHRS; index++) begin
      if (model_mshr[index].busy && model_mshr[index].allocating && !model_mshr[index].closed &&
          !model_mshr[index].install_sent && cycle_count >= model_mshr[index].fill_at) begin
        install_valid = 1'b1;
        install = '{mshr: MSHR_W'(index), line: model_mshr[index].line,
                    set: SET_W'(model_mshr[index].set), way: WAY_W'(model_mshr[index].way),
                    part: model_tags[model_mshr[index].set][model_mshr[index].way].part,
                    dirty: model_mshr[index].dirty, error: model_mshr[index].error};
        break;
      end
    end
    if (($urandom % 100) < land_gap_percent) install_valid = 1'b0;
  endfunction

  function automatic void drive_maint();
    maint_valid = maint_queue.size() > 0 && ($urandom % 100) >= land_gap_percent;
    maint = maint_valid ? maint_queue[0] : '0;
    maint.urgent = maint.urgent || walker_behind;  // shown with or without a step
    maint_keeper = maint_valid && keeper_queued && maint.op == OP_FLUSH &&
                   int'(maint.set) == flush_wait_set;
  endfunction

  function automatic void drive_rcw();
    rcw_valid = rcw_queue.size() > 0 && ($urandom % 100) >= land_gap_percent;
    rcw = rcw_valid ? rcw_queue[0] : '0;
  endfunction

  function automatic logic [575:0] random_word();
    logic [575:0] word;
    for (int chunk = 0; chunk < 18; chunk++) word[chunk*32+:32] = $urandom;
    return word;
  endfunction

  // TAG ARRAY BACK DOOR
  // The array is built from four wrappers of 256 sets each.
  function automatic logic [575:0] tag_word(int set);
    case (set >> 8)
      0: return dut.u_store.g_row[0].u_ram.memory_q[set & 255];
      1: return dut.u_store.g_row[1].u_ram.memory_q[set & 255];
      2: return dut.u_store.g_row[2].u_ram.memory_q[set & 255];
      default: return dut.u_store.g_row[3].u_ram.memory_q[set & 255];
    endcase
  endfunction

  function automatic void set_tag_word(int set, logic [575:0] word);
    case (set >> 8)
      0: dut.u_store.g_row[0].u_ram.memory_q[set & 255] = word;
      1: dut.u_store.g_row[1].u_ram.memory_q[set & 255] = word;
      2: dut.u_store.g_row[2].u_ram.memory_q[set & 255] = word;
      default: dut.u_store.g_row[3].u_ram.memory_q[set & 255] = word;
    endcase
  endfunction

  // A RAM output is trusted only in the cycle after its read.
  function automatic void scramble_outputs();
    if (!scramble) return;
    if (!(tag_read_last && tag_row_last == 0)) dut.u_store.g_row[0].u_ram.rdata_q = random_word();
    if (!(tag_read_last && tag_row_last == 1)) dut.u_store.g_row[1].u_ram.rdata_q = random_word();
    if (!(tag_read_last && tag_row_last == 2)) dut.u_store.g_row[2].u_ram.rdata_q = random_word();
    if (!(tag_read_last && tag_row_last == 3)) dut.u_store.g_row[3].u_ram.rdata_q = random_word();
    if (!plru_read_last) dut.u_store.u_plru_ram.rdata_q = 15'($urandom);
  endfunction

  // A write names a free line of the write data buffer, which it holds until its commit.
  bit [WDB_SLOTS-1:0] wdb_busy;

  function automatic int free_wdb();
    for (int slot = 0; slot < WDB_SLOTS; slot++) if (!wdb_busy[slot]) return slot;
    return -1;
  endfunction

  function automatic void drive_request();
    full_req_t head;
    req_valid = 1'b0;
    if (pending.size() > 0 && ($urandom % 100) >= gap_percent) begin
      head = pending[0];
      if (head.write) begin
        if (free_wdb() < 0) return;
        pending[0].wdb_slot = WDB_W'(free_wdb());
        head = pending[0];
      end
      req_valid = 1'b1;
      req = '{write: head.write, full_line: head.full_line, line: head.line, part: head.part,
              noalloc: head.hint == HINT_NOALLOC, excl: head.excl,
              slot: head.write ? {1'b0, head.wdb_slot} : SLOT_W'($urandom)};
      req_fields = '{beat_mask: head.beat_mask, crit_beat: head.crit_beat, hint: head.hint,
                     port: head.port, id: head.id, rb_slot: head.rb_slot, wr_slot: head.wr_slot};
    end
  endfunction

  // One cycle of the testbench, run at the falling edge
  // Every cycle of the testbench runs here, at the falling edge, and tests wait for it.
  bit   running;
  event cycle_done;

  always @(negedge clk) begin
    if (running) begin
      cycle_count++;
      decide_mshr_free_valid = drive_mshr_free_valid;
      decide_mshr_free_index = drive_mshr_free_index;
      decide_wb_free_valid = drive_wb_free_valid;
      decide_wb_free_index = drive_wb_free_index;
      decide_keep_on = drive_keep_on;
      decide_keep_index = drive_keep_index;
      decide_keep_flush = drive_keep_flush;
      decide_keep_key = drive_keep_key;
      if (grant_flush !== expect_grant_flush) begin
        fail($sformatf("flush grant %b, model %b", grant_flush, expect_grant_flush));
      end
      tag_read_last = tag_read_next;
      tag_row_last = tag_row_next;
      plru_read_last = plru_read_next;
      scramble_outputs();
      // The CAM answers of this cycle, and the lookup of the op now in T1 against the model
      // before it takes the commit now on commit_o
      mshr_cam = mshr_cam_next;
      wb_cam = wb_cam_next;
      lookup_cams();
      if (rst_n) check_commit();
      if (rst_n && err_evt.valid) err_pulses++;
      launch_last = launch;
      launch_gate_last = data_op_of(commit);
      if (rst_n && read_ahead) ahead_cycles++;
      if (rst_n && launch.valid && (ahead_last != '0)) ahead_launches++;
      ahead_last = {ahead_last[1:0], read_ahead};
      if (pass_start) pass_starts++;
      if (dut.tag_reread_q) rereads++;
      if (init_done_at != 0 && cycle_count >= init_done_at) init_done = 1'b1;
      drive_free_lists();
      release_entries();
      drop_released_hits();
      drive_install();
      drive_request();
      drive_maint();
      drive_rcw();
      data_ready = ($urandom % 100) >= stall_percent;
      #1;
      tag_read_next = dut.u_store.tag_req_q && !dut.u_store.tag_we_q;
      tag_row_next = int'(dut.u_store.tag_addr_q >> 8);
      plru_read_next = dut.u_store.plru_re_q;
      if (maint_valid && maint_ready) begin
        if (maint_keeper) begin
          keeper_queued   = 1'b0;
          keeper_inflight = 1'b1;
        end
        maint_issued.push_back(maint_queue.pop_front());
      end
      if (rcw_valid && rcw_ready) rcw_issued.push_back(rcw_queue.pop_front());
      if (dut.u_issue.req_landed && dut.u_issue.req_take) landed_req++;
      if (dut.u_issue.install_landed && dut.u_issue.install_take) landed_install++;
      if (dut.u_issue.rcw_landed && dut.u_issue.rcw_take) landed_rcw++;
      if (dut.u_issue.maint_landed && dut.u_issue.maint_take) landed_maint++;
      if (req_valid && req_ready) begin
        model_op_t op;
        op.seq = seq_next++;
        op.req = pending[0];
        if (op.req.write) wdb_busy[op.req.wdb_slot] = 1'b1;
        op.parked = 1'b0;
        op.last_issue = cycle_count;
        op.wait_mshr = -1;
        model_ops[key_of(op.req)] = op;
        void'(pending.pop_front());
      end
      if (install_valid && install_ready) begin
        model_mshr[int'(install.mshr)].install_sent = 1'b1;
      end
      if (cycle_count > Watchdog) begin
        fail("watchdog expired");
        finish();
      end
      ->cycle_done;
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  // STIMULUS HELPERS
  function automatic full_req_t make_request(line_addr_t line, bit write, bit full, hint_e hint,
                                             int part, bit excl, int port, int id);
    full_req_t request;
    int   key;
    request = '0;
    key = seq_next + pending.size();
    request.write = write;
    request.full_line = write && full;
    request.line = line;
    request.beat_mask = (write && !full) ? BEATS'(1 + $urandom % 3) : '1;
    request.crit_beat = 1'($urandom);
    request.part = PART_W'(part);
    request.hint = hint;
    request.excl = excl;
    request.port = PORT_W'(port);
    request.id = S_ID_W'(id);
    {request.rb_slot, request.wr_slot} = 11'(key);
    return request;
  endfunction

  function automatic void push(line_addr_t line, bit write, bit full, hint_e hint, int part,
                               bit excl = 0, int port = 0, int id = 0);
    pending.push_back(make_request(line, write, full, hint, part, excl, port, id));
    outstanding++;
  endfunction

  function automatic void push_random(line_addr_t lines[$], int parts);
    int     choice;
    bit     write;
    bit     full;
    hint_e  hint;
    bit     excl;
    int     port;
    choice = $urandom % 100;
    write = choice < 45;
    full = write && ($urandom % 2);
    hint = hint_e'($urandom % 4);
    port = int'($urandom % NumPorts);
    excl = ($urandom % 100) < 10;
    push(lines[$urandom%lines.size()], write, full, hint, int'($urandom % parts), excl, port,
         int'($urandom % 4));
  endfunction

  // Every table change takes a new version, so a commit's version names what it read.
  task automatic commit_tables();
    tables.version = tables.version + 1'b1;
    for (int part = 0; part < PARTS; part++) begin
      mask_history[int'(tables.version)][part] = tables.entry[part].ways;
      decay_history[int'(tables.version)][part] = tables.entry[part].decay;
      armed_history[int'(tables.version)][part] = tables.armed[part];
      epoch_history[int'(tables.version)][part] = tables.epoch[part];
    end
  endtask

  task automatic set_masks(bit [15:0] masks[PARTS]);
    for (int part = 0; part < PARTS; part++) tables.entry[part].ways = masks[part];
    commit_tables();
  endtask

  task automatic set_decay(int part, bit decay, bit armed);
    tables.entry[part].decay = decay;
    tables.armed[part] = armed;
    commit_tables();
  endtask

  task automatic step_epoch(int part);
    tables.epoch[part] = tables.epoch[part] + 1'b1;
    commit_tables();
  endtask

  // Whole tag array against the model; corrupt or fill-pending entries are compared too.
  // Every stored word must also be a clean codeword. The design edits check bits in place, so
  // they are compared with the code's own encoder function.
  function automatic void check_tag_array();
    int mismatches;
    int bad_words;
    mismatches = 0;
    bad_words = 0;
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        tag_entry_t             entry;
        logic [TAG_CHECK_W-1:0] check;
        model_tag_t             want;
        logic [575:0]           word;
        word  = tag_word(set);
        entry = tag_entry_t'(word[way*TAG_ENTRY_W+:TAG_DATA_W]);
        check = word[way*TAG_ENTRY_W+TAG_DATA_W+:TAG_CHECK_W];
        if (check !== slc_ecc_pkg::tag_check(entry)) begin
          if (bad_words < 10) begin
            fail($sformatf(
                 "tag array set %0d way %0d: check bits %b, entry %h encodes to %b",
                 set,
                 way,
                 check,
                 entry,
                 slc_ecc_pkg::tag_check(
                   entry
                 )
                 ));
          end
          bad_words++;
        end
        want = model_tags[set][way];
        if (entry.valid != want.valid ||
            (want.valid && (entry.dirty != want.dirty || entry.part != want.part ||
                            key_tag(
            entry.key, HasStamp
          ) != tag_of(
            want.line, SliceBits
          ) || (HasStamp && entry.key[1:0] != want.stamp)))) begin
          if (mismatches < 10) begin
            fail($sformatf(
                 "tag array set %0d way %0d: %b%b part %0d key %h, model %b%b part %0d line %h stamp %0d",
                 set,
                 way,
                 entry.valid,
                 entry.dirty,
                 entry.part,
                 entry.key,
                 want.valid,
                 want.dirty,
                 want.part,
                 want.line,
                 want.stamp
                 ));
          end
          mismatches++;
        end
      end
    end
    if (mismatches > 0) fail($sformatf("%0d tag entries differ from the model", mismatches));
    if (bad_words > 0) fail($sformatf("%0d tag words are not clean codewords", bad_words));
  endfunction

  task automatic wait_idle(int limit = 20000);
    int start;
    start = cycle_count;
    while (outstanding > 0 || pending.size() > 0) begin
      step();
      if (cycle_count - start > limit) begin
        fail($sformatf("%0d ops still outstanding", outstanding));
        return;
      end
    end
  endtask

  task automatic drain_resources();
    int start;
    bit busy;
    start = cycle_count;
    do begin
      step();
      busy = 1'b0;
      foreach (model_mshr[index]) busy |= model_mshr[index].busy;
      foreach (model_wb[index]) busy |= model_wb[index].busy;
    end while (busy && cycle_count - start < 20000);
    if (busy) fail("MSHRs or write-back entries never released");
  endtask

  task automatic finish();
    if (outcome_count[OUT_INIT] != SETS) fail($sformatf("%0d init steps", outcome_count[OUT_INIT]));
    if (pass_starts != walk_zero_commits) begin
      fail($sformatf(
           "%0d pass start pulses for %0d walk steps of set 0", pass_starts, walk_zero_commits));
    end
    if (launch_held.size() != 0) fail($sformatf("%0d launches with no commit", launch_held.size()));
    if (launch_hits != 0 && ahead_launches == 0) fail("no launch came after the read-ahead flag");
    foreach (outcome_count[outcome])
      $display("  %-22s %0d", outcome.name(), outcome_count[outcome]);
    $display("launches %0d at commit (%0d read hits), %0d in stalled T4 cycles", launch_commits,
             launch_hits, launch_stalled);
    $display("read-ahead flag high in %0d cycles, before %0d launch cycles", ahead_cycles,
             ahead_launches);
    $display("commits %0d, parks %0d, cycles %0d, dead victims %0d", commits, parks, cycle_count,
             dead_victims);
    $display("entries taken right after release: %0d MSHRs, %0d write-back entries", mshr_reuses,
             wb_reuses);
    $display("releases racing a read merge: %0d, a forward: %0d", mshr_races, wb_races);
    $display("parks right behind the commit that took the last entry: %0d MSHR, %0d write-back",
             mshr_pair_parks, wb_pair_parks);
    $display("landed ops issued: %0d requests, %0d installs, %0d rewrites, %0d steps", landed_req,
             landed_install, landed_rcw, landed_maint);
    if (errors == 0) $display("RESULT: PASS %s", test_name);
    else $display("RESULT: FAIL %s with %0d errors", test_name, errors);
    $finish;
  endtask

  // TESTS
  `include "tb_tagpipe_tests.svh"

  initial begin
    bit [15:0] masks[PARTS];
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_set";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    mshr_limit = MSHRS;
    wb_limit = WBS;
    fill_min = 4;
    fill_max = 40;
    retire_min = 1;
    retire_max = 12;
    wb_full_min = 2;
    wb_full_max = 12;
    wb_free_min = 5;
    wb_free_max = 60;
    stall_percent = 10;
    gap_percent = 10;
    land_gap_percent = 0;
    walker_behind = 1'b0;
    error_percent = 5;
    mshr_hold = 1'b0;
    wb_hold = 1'b0;
    race_percent = 0;
    foreach (model_mshr[index]) model_mshr[index].busy = 1'b0;
    foreach (model_wb[index]) model_wb[index].busy = 1'b0;
    foreach (wb_freed_cycle[index]) wb_freed_cycle[index] = -10;
    foreach (model_resv[index]) model_resv[index].valid = 1'b0;
    for (int set = 0; set < SETS; set++) begin
      model_plru[set] = '0;
      for (int way = 0; way < WAYS; way++) model_tags[set][way] = '{0, 0, 0, '0, 0};
    end

    rst_n = 1'b0;
    running = 1'b0;
    req_valid = 1'b0;
    req = '0;
    install_valid = 1'b0;
    install = '0;
    rcw_valid = 1'b0;
    rcw = '0;
    mshr_freed = '0;
    wb_freed = '0;
    mshr_cam = '0;
    wb_cam = '0;
    data_ready = 1'b1;
    launch_last = '0;
    launch_gate_last = 1'b0;
    maint_keeper = 1'b0;
    flush_wait = 1'b0;
    mshr_hidden = '0;
    wb_hidden = '0;
    mshr_cam_next = '0;
    wb_cam_next = '0;
    last_mshr_take = -10;
    last_wb_take = -10;
    keep_returned = 1'b0;
    expect_grant_flush = 1'b0;
    drive_keep_on = 1'b0;
    drive_keep_index = 0;
    drive_keep_flush = 1'b0;
    drive_keep_key = -1;
    drive_mshr_free_valid = 1'b1;
    drive_mshr_free_index = 0;
    drive_wb_free_valid = 1'b1;
    drive_wb_free_index = 0;
    keep_mode = 1'b0;
    keep_on = 1'b0;
    keep_key = -1;
    keep_entry = 0;
    keep_index = 0;
    keep_waiter_key = -1;
    foreach (wb_release_now[index]) wb_release_now[index] = 1'b0;
    maint_valid = 1'b0;
    maint = '0;
    init_done = 1'b0;
    init_done_at = 0;
    flush_sel = '0;
    flush_revisit = 1'b1;
    scramble = 1'b1;
    walk_pointer = SETS;
    foreach (view_cur[part]) begin
      view_cur[part] = '0;
      view_prev[part] = '0;
    end
    for (int set = 0; set < SETS; set++)
    maint_queue.push_back('{op: OP_INIT, set: SET_W'(set), default: '0});
    tables = '0;
    tables.version = '1;
    foreach (masks[part]) masks[part] = 16'hFFFF;
    set_masks(masks);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    running = 1'b1;
    while (!init_done) step();
    run_test();
    wait_maint();
    run_cycles(20);
    check_tag_array();
    finish();
  end

endmodule
