// Commit decision of the tag pipeline for the op in T4.
module slc_tagpipe_decide
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
#(
  parameter int unsigned SLICE_BITS = 3,
  parameter bit          HAS_STAMP  = 1'b1
) (
  // Stage records are shared with the pipe, and a decision reads only some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_op_t            op_i,
  input  hazard_t             hazard_i,        // already current against releases
  input  lookup_t             lookup_i,
  input  tag_err_t            tag_err_i,
  input  logic [WAY_W-1:0]    focus_way_i,     // hit, victim, lowest flush match or scrub way
  input  tag_entry_t          focus_entry_i,
  input  logic                hit_stale_i,     // hit way's stamp differs from its owner's view
  input  logic [STAMP_W-1:0]  hit_view_i,      // that view
  input  flush_cmd_t          flush_sel_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                mshr_free_valid_i,
  input  logic [MSHR_W-1:0]   mshr_free_index_i,
  input  logic                wb_free_valid_i,
  input  logic [WB_W-1:0]     wb_free_index_i,
  input  logic                excl_live_i,     // reservation of the op's port, ID and line
  input  logic                mshr_freed_recent_i,
  input  logic                any_freed_recent_i,
  output decision_t           decision_o
);

  logic       is_read;
  logic       is_write;
  logic       full_line;
  logic       excl_fail;
  tag_entry_t fresh_entry;
  tag_entry_t hit_entry;
  tag_entry_t touched_entry;  // hit entry with its stamp brought up to the owner's view
  logic       stale;

  assign is_read   = op_i.op == OP_READ;
  assign is_write  = op_i.op == OP_WRITE;
  assign full_line = op_i.req.full_line;
  assign excl_fail = is_write && op_i.req.excl && !excl_live_i;

  always_comb begin
    fresh_entry       = '0;
    fresh_entry.valid = 1'b1;
    fresh_entry.dirty = is_write || op_i.fill_dirty;
    fresh_entry.part  = op_i.req.part;
    fresh_entry.key   = make_key(tag_of(op_i.req.line, SLICE_BITS), lookup_i.alloc_stamp,
                                 HAS_STAMP);
  end

  // Hit stamp refresh. On a hit the focus way is the hit way, on a miss the victim.
  assign hit_entry = focus_entry_i;
  assign stale     = HAS_STAMP && hit_stale_i;

  always_comb begin
    touched_entry = hit_entry;
    if (stale) touched_entry.key[STAMP_W-1:0] = hit_view_i;
  end

  function automatic decision_t park(decision_t base, wait_e kind, logic [WAIT_INDEX_W-1:0] index,
                                     logic woken);
    decision_t result;
    result            = base;
    result.outcome    = OUT_PARK;
    result.park       = 1'b1;
    result.wait_kind  = kind;
    result.wait_index = index;
    result.woken      = woken;
    return result;
  endfunction

  // Allocating miss: victim way, MSHR when fetching, write-back entry for a dirty victim. The
  // focus entry is the victim's.
  function automatic decision_t allocate(decision_t base, outcome_e outcome, logic fetch);
    decision_t result;
    logic      victim_valid;
    logic      victim_dirty;
    result       = base;
    victim_valid = focus_entry_i.valid;
    victim_dirty = focus_entry_i.dirty;
    if (!lookup_i.victim_found) begin
      result = park(base, WAIT_SET, '0, mshr_freed_recent_i);
    end else if (fetch && !mshr_free_valid_i) begin
      result = park(base, WAIT_ANY_MSHR, '0, any_freed_recent_i);
    end else if (victim_valid && victim_dirty && !wb_free_valid_i) begin
      result         = park(base, WAIT_ANY_MSHR, '0, any_freed_recent_i);
      result.wait_wb = 1'b1;
    end else begin
      result.outcome     = outcome;
      result.way         = lookup_i.victim_way;
      result.entry_write = 1'b1;
      result.new_entry   = fresh_entry;
      result.plru_write  = 1'b1;
      result.plru_touch  = 1'b1;
      result.alloc_mshr  = fetch;
      result.mshr        = mshr_free_index_i;
      result.evict       = victim_valid;
      result.victim      = victim_valid && victim_dirty;
      result.alloc_wb    = victim_valid && victim_dirty;
      result.wb          = wb_free_index_i;
      result.ev_install  = 1'b1;
      result.ev_remove   = victim_valid;
      result.remove_part = focus_entry_i.part;
    end
    return result;
  endfunction

  // REQUESTS
  function automatic decision_t decide_request();
    decision_t result;
    result = '0;
    result.outcome   = OUT_SKIP;
    result.wait_kind = WAIT_NONE;
    result.ack_resp  = RESP_OKAY;

    if (lookup_i.line_wait) begin
      result = park(result, WAIT_LINE, WAIT_INDEX_W'(lookup_i.line_entry), 1'b0);
    end else if (hazard_i.mshr_hit && is_read) begin
      if (hazard_i.mshr_targets_full) begin
        result = park(result, WAIT_MSHR, WAIT_INDEX_W'(hazard_i.mshr_index), 1'b0);
      end else begin
        result.outcome = OUT_RD_MERGE;
        result.mshr    = hazard_i.mshr_index;
        result.way     = lookup_i.hit_way;
      end
    end else if (hazard_i.mshr_hit) begin
      if (hazard_i.mshr_has_reads || hazard_i.mshr_noalloc) begin
        result = park(result, WAIT_MSHR, WAIT_INDEX_W'(hazard_i.mshr_index), 1'b0);
      end else if (!excl_fail) begin
        // The merge marks the fill-pending way dirty in its own set write.
        result.outcome     = OUT_WR_MERGE;
        result.mshr        = hazard_i.mshr_index;
        result.way         = lookup_i.hit_way;
        result.entry_write     = lookup_i.hit && !hit_entry.dirty;
        result.new_entry       = hit_entry;
        result.new_entry.dirty = 1'b1;
      end
    end else if (hazard_i.wb_hit) begin
      if (is_read && hazard_i.wb_full_line && !hazard_i.wb_freed) begin
        result.outcome = OUT_RD_FORWARD;
        result.wb      = hazard_i.wb_index;
      end else begin
        result = park(result, WAIT_WB, WAIT_INDEX_W'(hazard_i.wb_index), hazard_i.wb_freed);
      end
    end else if (lookup_i.hit) begin
      result.way        = lookup_i.hit_way;
      result.plru_write = !excl_fail;
      result.plru_touch = !excl_fail;
      result.new_entry  = touched_entry;
      if (is_read) begin
        result.outcome     = OUT_RD_HIT;
        result.entry_write = stale;
      end else if (!excl_fail) begin
        result.outcome         = OUT_WR_HIT;
        result.entry_write     = !hit_entry.dirty || stale;
        result.new_entry.dirty = 1'b1;
      end
    end else if (is_read) begin
      if (lookup_i.can_alloc) begin
        result = allocate(result, OUT_RD_MISS, 1'b1);
      end else if (!mshr_free_valid_i) begin
        result = park(result, WAIT_ANY_MSHR, '0, any_freed_recent_i);
      end else begin
        result.outcome    = OUT_RD_MISS_NOALLOC;
        result.alloc_mshr = 1'b1;
        result.mshr       = mshr_free_index_i;
      end
    end else if (!excl_fail) begin
      if (lookup_i.can_alloc && full_line) begin
        result = allocate(result, OUT_WR_MISS_FULL, 1'b0);
      end else if (lookup_i.can_alloc) begin
        result = allocate(result, OUT_WR_MISS_PARTIAL, 1'b1);
      end else if (!wb_free_valid_i) begin
        result         = park(result, WAIT_ANY_MSHR, '0, any_freed_recent_i);
        result.wait_wb = 1'b1;
      end else begin
        result.outcome  = OUT_WR_AROUND;
        result.alloc_wb = 1'b1;
        result.wb       = wb_free_index_i;
      end
    end

    // An exclusive write without its reservation writes nothing unless it had to park first.
    if (excl_fail && !result.park) begin
      result            = '0;
      result.outcome    = OUT_EXCL_FAIL;
      result.wait_kind  = WAIT_NONE;
      result.ack_resp   = RESP_OKAY;
    end

    if (!result.park) begin
      result.ack        = is_write;
      result.ack_resp   = (is_write && op_i.req.excl && !excl_fail) ? RESP_EXOKAY : RESP_OKAY;
      result.excl_set   = is_read && op_i.req.excl;
      result.excl_clear = is_write && !excl_fail;
      result.ev_rd_hit  = result.outcome == OUT_RD_HIT;
      result.ev_rd_miss = (result.outcome == OUT_RD_MISS) ||
                          (result.outcome == OUT_RD_MISS_NOALLOC) ||
                          (result.outcome == OUT_RD_MERGE) ||
                          (result.outcome == OUT_RD_FORWARD);
    end
    return result;
  endfunction

  // FLUSH STEP
  // The lowest matching way is processed. A dirty line needs a write-back entry unless it
  // is only dropped, and without one the step does nothing and asks for another visit.
  function automatic decision_t decide_flush(decision_t base);
    decision_t  result;
    tag_entry_t entry;
    logic       write_back;
    logic       clean;
    result     = base;
    entry      = focus_entry_i;
    clean      = flush_sel_i.op == FLUSH_CLEAN;
    write_back = entry.dirty && (flush_sel_i.op != FLUSH_INV);
    result.way = focus_way_i;
    if (!lookup_i.flush_any) begin
      result.outcome = OUT_SKIP;
    end else if (write_back && !wb_free_valid_i) begin
      result.outcome = OUT_SKIP;
      result.again   = 1'b1;
    end else begin
      result.outcome     = clean ? OUT_FLUSH_CLEAN : OUT_FLUSH_INV;
      result.entry_write = 1'b1;
      result.new_entry   = clean ? entry : '0;
      result.new_entry.dirty = 1'b0;
      result.victim      = write_back;
      result.alloc_wb    = write_back;
      result.wb          = wb_free_index_i;
      result.evict       = !clean;
      result.ev_remove   = !clean;
      result.remove_part = entry.part;
      result.again       = lookup_i.flush_more;
    end
    result.part = entry.part;
    return result;
  endfunction

  // INSTALL, INITIALIZATION, REWRITE AND WALK
  function automatic decision_t decide_other();
    decision_t result;
    logic      holds;
    result = '0;
    result.outcome   = OUT_SKIP;
    result.wait_kind = WAIT_NONE;
    result.ack_resp  = RESP_OKAY;
    result.way       = op_i.way;
    holds = lookup_i.hit && (lookup_i.hit_way == op_i.way);

    case (op_i.op)
      OP_INSTALL: begin
        result.mshr = op_i.mshr;
        if (op_i.fill_error && !op_i.fill_dirty) begin
          result.outcome     = OUT_INSTALL_DROP;
          result.entry_write = holds;
          result.new_entry   = '0;
          result.ev_remove   = holds;
          result.remove_part = hit_entry.part;
        end else begin
          // The tag was written at miss commit; rewrite it only if an error removed it.
          result.outcome     = OUT_INSTALL;
          result.entry_write = !holds || (op_i.fill_dirty && !hit_entry.dirty);
          result.new_entry   = fresh_entry;
          if (holds) begin
            result.new_entry       = hit_entry;
            result.new_entry.dirty = 1'b1;
          end
        end
      end
      OP_INIT: begin
        result.outcome    = OUT_INIT;
        result.clear_set  = 1'b1;
        result.plru_write = 1'b1;
      end
      OP_RCW: begin
        result.outcome = holds ? OUT_RCW : OUT_SKIP;
      end
      OP_WALK: begin
        result.outcome = OUT_WALK;
        result.restamp = HAS_STAMP && (lookup_i.restamp != '0);
        result.scrub   = op_i.scrub && focus_entry_i.valid &&
                         !hazard_i.fill_pending[op_i.way];
        result.way     = result.scrub ? op_i.way : '0;
      end
      OP_FLUSH: begin
        result = decide_flush(result);
      end
      default: begin
        result.outcome = OUT_SKIP;
      end
    endcase
    return result;
  endfunction

  always_comb begin
    if (op_is_request(op_i.op)) begin
      decision_o = decide_request();
    end else begin
      decision_o = decide_other();
    end
    decision_o.set_write = decision_o.entry_write || decision_o.clear_set || decision_o.restamp ||
                           tag_err_i.ce || tag_err_i.ue;
  end

endmodule
