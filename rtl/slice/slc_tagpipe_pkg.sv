// Stage records and helper functions of the slice tag pipeline.
package slc_tagpipe_pkg;
  import slc_pkg::*;

  localparam int unsigned EXCL_ENTRIES = 8;
  localparam int unsigned WAIT_INDEX_W = 5;  // widest of MSHR, write-back and replay indices
  localparam int unsigned PLRU_LEVELS = 4;

  typedef tag_entry_t [WAYS-1:0] tag_set_t;
  typedef tag_word_t [WAYS-1:0] tag_word_set_t;  // RAM word, way 0 in the low bits

  // Request of a parked op that sits in the replay array, the line stays in flops. The rest
  // of its fields wait in the field table under its slot.
  typedef struct packed {
    logic                  write;
    logic                  full_line;
    logic [PART_W-1:0]     part;
    logic                  noalloc;
    logic                  excl;
    logic [SLOT_W-1:0]     slot;
  } replay_payload_t;

  // Op carried from T1 to T4
  typedef struct packed {
    op_e                  op;
    logic                 replay;      // issued from the replay queue
    logic [REPLAY_W-1:0]  entry;       // its replay entry
    logic [WAY_W-1:0]     way;         // install, rewrite or scrub way
    logic                 scrub;       // walk step with a scrub due
    logic                 keeper;      // flush step a kept write-back entry waits for
    logic [MSHR_W-1:0]    mshr;        // installing entry
    logic                 fill_dirty;
    logic                 fill_error;
    req_t                 req;         // line and part are used by every op
  } pipe_op_t;

  // Hazard answers captured at T2, kept current against releases until T4
  typedef struct packed {
    logic                 mshr_hit;
    logic [MSHR_W-1:0]    mshr_index;
    logic                 mshr_has_reads;
    logic                 mshr_targets_full;
    logic                 mshr_noalloc;
    logic [WAYS-1:0]      fill_pending;
    logic                 wb_hit;
    logic [WB_W-1:0]      wb_index;
    logic                 wb_full_line;
    logic                 wb_freed;    // entry released after the lookup
    logic [REPLAYS-1:0]   parked;      // older parked ops on the line
  } hazard_t;

  // Tag error found at T2
  typedef struct packed {
    logic                 ce;
    logic                 ue;
    logic [WAY_W-1:0]     way;         // reported way, uncorrectable first
    logic [TAG_CHECK_W-1:0] syndrome;
  } tag_err_t;

  // Lookup results produced at T3. The entries of the hit, victim and flushed ways are not
  // copied here: T4 reads the one way it needs from its own copy of the set.
  typedef struct packed {
    logic                 hit;
    logic [WAY_W-1:0]     hit_way;
    logic [WAYS-1:0]      mask;          // requester's ways in the tables read at T3, kept for
                                         // the mask assertion only (no logic reads it)
    logic                 can_alloc;     // hint and mask allow allocation
    logic                 victim_found;  // a way of the mask that is not fill-pending
    logic [WAY_W-1:0]     victim_way;
    logic                 line_wait;     // an older parked op holds the line
    logic [REPLAY_W-1:0]  line_entry;    // youngest such op
    logic [PLRU_W-1:0]    plru;
    logic [PARTS-1:0]     decay;         // decay enables read at T3
    logic [STAMP_W-1:0]   alloc_stamp;   // requester's view
    logic [WAYS-1:0]      restamp;       // walk step moves the stamp one epoch on
    logic                 flush_any;     // some way matches the flush selector
    logic                 flush_more;    // more than one does
    logic [WAY_W-1:0]     flush_way;     // lowest matching way
  } lookup_t;

  // T4 decision
  typedef struct packed {
    outcome_e             outcome;
    logic [WAY_W-1:0]     way;
    logic                 set_write;
    logic                 entry_write;   // new_entry replaces way
    tag_entry_t           new_entry;
    logic                 clear_set;     // initialization
    logic                 plru_write;
    logic                 plru_touch;    // otherwise cleared
    logic                 alloc_mshr;
    logic                 alloc_wb;
    logic                 victim;        // dirty victim into write-back entry
    logic                 evict;         // valid victim removed
    logic [MSHR_W-1:0]    mshr;
    logic [WB_W-1:0]      wb;
    logic                 park;
    wait_e                wait_kind;
    logic [WAIT_INDEX_W-1:0] wait_index;
    logic                 woken;
    logic                 wait_wb;       // parked for want of a write-back entry
    logic                 excl_set;
    logic                 excl_clear;
    logic                 ack;
    axi_resp_e            ack_resp;
    logic                 ev_install;
    logic                 ev_remove;
    logic [PART_W-1:0]    remove_part;
    logic                 ev_rd_hit;
    logic                 ev_rd_miss;
    logic                 restamp;       // walk step applies lookup restamps
    logic                 again;
    logic                 scrub;
    logic [PART_W-1:0]    part;          // owner of the line a flush step processed
  } decision_t;

  // The set of an op is the set field of its line. An op that names no line (initialization,
  // walk and flush steps) carries only its set there.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] op_set(pipe_op_t op, int unsigned k);
    return set_of(op.req.line, k);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic line_addr_t set_line(logic [SET_W-1:0] set, int unsigned k);
    return line_addr_t'(set) << k;
  endfunction

  function automatic logic op_reads_tags(op_e op);
    return op != OP_INIT;
  endfunction

  function automatic logic op_is_request(op_e op);
    return (op == OP_READ) || (op == OP_WRITE);
  endfunction

  function automatic logic op_is_maint(op_e op);
    return (op == OP_WALK) || (op == OP_FLUSH);
  endfunction

  // A commit that gives the data unit an op to queue, as the data unit decodes the record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic sends_data_op(decision_t decision);
    return decision.victim || (decision.scrub && (decision.outcome == OUT_WALK)) ||
           (decision.outcome inside {OUT_RD_HIT, OUT_WR_HIT, OUT_WR_MISS_FULL, OUT_WR_MISS_PARTIAL,
                                     OUT_WR_MERGE, OUT_WR_AROUND, OUT_EXCL_FAIL, OUT_INSTALL,
                                     OUT_RCW});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A data op that only reads a line and writes back its own corrected words: a rewrite or
  // a walk step's scrub. A launched read hit may pass it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rewrites_data(decision_t decision);
    return !decision.victim && ((decision.outcome == OUT_RCW) ||
                                (decision.scrub && (decision.outcome == OUT_WALK)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The line is left out, it stays in the replay queue's flops.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic replay_payload_t payload_of(req_t req);
    replay_payload_t payload;
    payload.write     = req.write;
    payload.full_line = req.full_line;
    payload.part      = req.part;
    payload.noalloc   = req.noalloc;
    payload.excl      = req.excl;
    payload.slot      = req.slot;
    return payload;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic req_t request_of(line_addr_t line, replay_payload_t payload);
    req_t req;
    req.write     = payload.write;
    req.full_line = payload.full_line;
    req.line      = line;
    req.part      = payload.part;
    req.noalloc   = payload.noalloc;
    req.excl      = payload.excl;
    req.slot      = payload.slot;
    return req;
  endfunction

  // CODEWORD EDITS
  // The tag code is linear, so a changed data bit moves the check bits by its H column and
  // an edited word needs no encoder.
  function automatic tag_word_t restamp_word(tag_word_t word);
    tag_word_t          result;
    logic [STAMP_W-1:0] stamp;
    stamp  = word.entry.key[STAMP_W-1:0] + 1'b1;
    result = word;
    result.entry.key[STAMP_W-1:0] = stamp;
    for (int unsigned index = 0; index < STAMP_W; index++) begin
      if (stamp[index] != word.entry.key[index]) result.check ^= slc_ecc_pkg::TAG_H[index];
    end
    return result;
  endfunction

  // Single-bit correction from a syndrome. The check bits returned always match the data
  // returned, also for an uncorrectable word, whose data is left as read.
  function automatic tag_word_t corrected_word(tag_word_t word, logic [TAG_CHECK_W-1:0] syndrome);
    tag_word_t           result;
    logic [TAG_DATA_W-1:0] flip;
    for (int unsigned index = 0; index < TAG_DATA_W; index++) begin
      flip[index] = syndrome == slc_ecc_pkg::TAG_H[index];
    end
    result.entry = word.entry ^ flip;
    result.check = word.check ^ ((|flip) ? '0 : syndrome);
    return result;
  endfunction

  function automatic logic uncorrectable(logic [TAG_CHECK_W-1:0] syndrome);
    logic data_bit;
    data_bit = 1'b0;
    for (int unsigned index = 0; index < TAG_DATA_W; index++) begin
      if (syndrome == slc_ecc_pkg::TAG_H[index]) data_bit = 1'b1;
    end
    return (syndrome != '0) && !data_bit && ($countones(syndrome) != 1);
  endfunction

  function automatic tag_word_t invalid_word(tag_word_t word);
    tag_word_t result;
    result             = word;
    result.entry.valid = 1'b0;
    if (word.entry.valid) result.check ^= slc_ecc_pkg::TAG_H[TAG_DATA_W-1];
    return result;
  endfunction

  // PLRU
  // Heap order: node n has children 2n+1 (lower ways) and 2n+2 (upper ways).
  // A bit of 0 sends the victim walk to the lower half.
  function automatic logic [PLRU_W-1:0] plru_update(logic [PLRU_W-1:0] bits, logic [WAY_W-1:0] way);
    logic [PLRU_W-1:0] next;
    int unsigned node;
    next = bits;
    node = 0;
    for (int unsigned level = 0; level < PLRU_LEVELS; level++) begin
      next[node] = !way[WAY_W-1-level];
      node = 2 * node + 1 + int'(way[WAY_W-1-level]);
    end
    return next;
  endfunction

endpackage
