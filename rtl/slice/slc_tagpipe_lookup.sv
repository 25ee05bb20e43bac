// T3 lookup of the tag pipeline: tag compare, epoch tests, flush match and victim.
module slc_tagpipe_lookup
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
#(
  parameter int unsigned SLICE_BITS = 3,
  parameter bit          HAS_STAMP  = 1'b1
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic [SLICE_W-1:0]              slice_index_i,

  // Op in T3
  input  logic                            valid_i,
  // The op record is shared with the pipe, and the lookup reads only some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_op_t                        op_i,
  input  hazard_t                         hazard_i,
  input  part_tables_t                    tables_i,
  input  flush_cmd_t                      flush_sel_i,     // start is not used here
  /* verilator lint_on UNUSEDSIGNAL */
  input  tag_set_t                        entries_i,
  input  logic [PLRU_W-1:0]               plru_i,
  input  logic [REPLAYS-1:0][REPLAYS-1:0] replay_older_i,

  // Epoch view
  input  logic [PARTS-1:0][EPOCH_W-1:0]   e_cur_i,
  input  logic [PARTS-1:0][EPOCH_W-1:0]   e_prev_i,
  input  logic [SET_W:0]                  walk_ptr_i,
  input  logic                            pass_pending_i,  // walk step of set 0 in T4
  input  logic [PARTS-1:0][EPOCH_W-1:0]   pending_epochs_i,

  output lookup_t                         lookup_o
);

  `include "slc_assert.svh"

  logic [WAYS-1:0]      valid_ways;
  logic [WAYS-1:0]      hit_ways;
  logic [MAX_TAG_W-1:0] tag;
  logic                 victim_found;
  logic [WAY_W-1:0]     victim_way;
  logic [REPLAYS-1:0]   youngest_parked;

  // TAG COMPARE
  assign tag = tag_of(op_i.req.line, SLICE_BITS);

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      valid_ways[way] = entries_i[way].valid;
      hit_ways[way]   = entries_i[way].valid &&
                        (key_tag(entries_i[way].key, HAS_STAMP) == tag);
    end
  end

  // EPOCH VIEW AND DEAD TEST
  // A walk step of set 0 still in T4 has not latched its epochs yet, so a walk step behind
  // it takes the new pass's pair from T4.
  logic [PARTS-1:0][EPOCH_W-1:0] view;
  logic [PARTS-1:0][EPOCH_W-1:0] walk_prev;
  logic [PARTS-1:0][EPOCH_W-1:0] walk_cur;
  logic [WAYS-1:0]               dead;
  logic [WAYS-1:0]               stale;
  logic [WAYS-1:0]               restamp;
  logic [WAYS-1:0][STAMP_W-1:0]  way_view;

  assign view = ({1'b0, op_i.set} < walk_ptr_i) ? e_cur_i : e_prev_i;

  always_comb begin
    if (op_i.set == '0) begin
      walk_prev = e_cur_i;
      walk_cur  = tables_i.epoch;
    end else if (pass_pending_i) begin
      walk_prev = e_cur_i;
      walk_cur  = pending_epochs_i;
    end else begin
      walk_prev = e_prev_i;
      walk_cur  = e_cur_i;
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      logic [PART_W-1:0]  owner;
      logic [STAMP_W-1:0] stamp;
      logic               decay;
      owner = entries_i[way].part;
      stamp = entries_i[way].key[STAMP_W-1:0];
      decay = tables_i.entry[owner].decay;
      way_view[way] = view[owner];
      dead[way]     = entries_i[way].valid && decay && tables_i.armed[owner] &&
                      (stamp == view[owner] + 1'b1);
      stale[way]    = decay && (stamp != view[owner]);
      restamp[way]  = (op_i.op == OP_WALK) && entries_i[way].valid &&
                      (walk_prev[owner] != walk_cur[owner]) &&
                      (stamp == walk_prev[owner] + 1'b1);
      if (!HAS_STAMP) begin
        way_view[way] = '0;
        dead[way]     = 1'b0;
        stale[way]    = 1'b0;
        restamp[way]  = 1'b0;
      end
    end
  end

  // FLUSH MATCH
  // The range end is registered from the held selector. A flush step reaches T3 at least
  // three cycles after the flush starts, so the register is always current by then.
  logic [LA_W:0]   range_end_q;  // saturated by the extra bit
  logic [WAYS-1:0] flush_match;

  always_ff @(posedge clk_i) begin
    range_end_q <= {1'b0, flush_sel_i.base} + {1'b0, flush_sel_i.lines};
  end

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      tag_entry_t entry;
      line_addr_t line;
      logic       selected;
      entry = entries_i[way];
      line  = line_of(slice_index_i, op_i.set, key_tag(entry.key, HAS_STAMP), SLICE_BITS);
      unique case (flush_sel_i.sel)
        SEL_PART:  selected = entry.part == flush_sel_i.part;
        SEL_RANGE: selected = (line >= flush_sel_i.base) && ({1'b0, line} < range_end_q);
        SEL_WAY:   selected = flush_sel_i.ways[way];
        default:   selected = 1'b0;
      endcase
      flush_match[way] = (op_i.op == OP_FLUSH) && (flush_sel_i.op != FLUSH_NONE) &&
                         entry.valid && !hazard_i.fill_pending[way] && selected &&
                         (entry.dirty || (flush_sel_i.op != FLUSH_CLEAN));
    end
  end

  // VICTIM
  slc_repl u_repl (
    .valid_i        (valid_ways),
    .dead_i         (dead),
    .fill_pending_i (hazard_i.fill_pending),
    .mask_i         (tables_i.entry[op_i.req.part].ways),
    .plru_i         (plru_i),
    .found_o        (victim_found),
    .way_o          (victim_way)
  );

  // YOUNGEST PARKED OP ON THE LINE
  always_comb begin
    for (int unsigned entry = 0; entry < REPLAYS; entry++) begin
      youngest_parked[entry] = hazard_i.parked[entry];
      for (int unsigned other = 0; other < REPLAYS; other++) begin
        if (other != entry && hazard_i.parked[other] && replay_older_i[entry][other]) begin
          youngest_parked[entry] = 1'b0;
        end
      end
    end
  end

  // LOOKUP RECORD
  always_comb begin
    tag_entry_t victim;
    lookup_o     = '0;
    lookup_o.hit = |hit_ways;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (hit_ways[way]) lookup_o.hit_way = WAY_W'(way);
    end
    lookup_o.hit_dirty    = entries_i[lookup_o.hit_way].dirty;
    lookup_o.hit_part     = entries_i[lookup_o.hit_way].part;
    lookup_o.mask         = tables_i.entry[op_i.req.part].ways;
    lookup_o.can_alloc    = (op_i.req.hint != HINT_NOALLOC) && (|lookup_o.mask);
    lookup_o.victim_found = victim_found;
    lookup_o.victim_way   = victim_way;
    victim                = entries_i[victim_way];
    lookup_o.victim_valid = victim.valid;
    lookup_o.victim_dirty = victim.dirty;
    lookup_o.victim_part  = victim.part;
    lookup_o.victim_line  = line_of(slice_index_i, op_i.set, key_tag(victim.key, HAS_STAMP),
                                    SLICE_BITS);
    lookup_o.line_wait    = |hazard_i.parked;
    for (int entry = REPLAYS - 1; entry >= 0; entry--) begin
      if (youngest_parked[entry]) lookup_o.line_entry = REPLAY_W'(entry);
    end
    lookup_o.version      = tables_i.version;
    lookup_o.plru         = plru_i;
    lookup_o.epochs       = HAS_STAMP ? tables_i.epoch : '0;
    lookup_o.armed        = HAS_STAMP ? tables_i.armed : '0;
    lookup_o.alloc_stamp  = HAS_STAMP ? view[op_i.req.part] : '0;
    lookup_o.way_view     = way_view;
    lookup_o.stale        = stale;
    lookup_o.restamp      = restamp;
    lookup_o.flush_match  = flush_match;
  end

  // ASSERTIONS
  `SLC_ASSERT(one_way_per_line_a, valid_i && op_reads_tags(op_i.op) |-> $onehot0(hit_ways))

endmodule
