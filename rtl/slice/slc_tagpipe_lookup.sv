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

  localparam int unsigned LOW_W = SET_W + SLICE_BITS;  // line bits under the tag
  localparam int unsigned TAG_W = LA_W - LOW_W;

  logic [WAYS-1:0]                valid_ways;
  logic [WAYS-1:0][MAX_TAG_W-1:0] way_tags;
  logic [WAYS-1:0]                hit_ways;
  logic [WAYS-1:0]                hit_first;
  logic [MAX_TAG_W-1:0]           tag;

  // TAG COMPARE
  assign tag = tag_of(op_i.req.line, SLICE_BITS);

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      valid_ways[way] = entries_i[way].valid;
      way_tags[way]   = key_tag(entries_i[way].key, HAS_STAMP);
      hit_ways[way]   = entries_i[way].valid && (way_tags[way] == tag);
    end
  end

  // A miss selects way 0 so that the hit fields stay defined on every op.
  always_comb begin
    logic below;
    below = 1'b0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      hit_first[way] = hit_ways[way] && !below;
      below          = below || hit_ways[way];
    end
    hit_first[0] = hit_ways[0] || !below;
  end

  // EPOCH VIEW
  // A walk step of set 0 still in T4 has not latched its epochs yet, so a walk step behind
  // it takes the new pass's pair from T4.
  logic [PARTS-1:0][EPOCH_W-1:0] view;
  logic [PARTS-1:0][EPOCH_W-1:0] walk_prev;
  logic [PARTS-1:0][EPOCH_W-1:0] walk_cur;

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

  // PARTITION FACTS
  logic [PARTS-1:0] decay;
  logic [PARTS-1:0] dead_ok;  // decay on and armed
  logic [PARTS-1:0] moved;    // walk step moves the epoch

  always_comb begin
    for (int unsigned part = 0; part < PARTS; part++) begin
      decay[part]   = tables_i.entry[part].decay;
      dead_ok[part] = tables_i.entry[part].decay && tables_i.armed[part];
      moved[part]   = (op_i.op == OP_WALK) && (walk_prev[part] != walk_cur[part]);
    end
  end

  // DEAD, STALE AND RESTAMP PER WAY
  // Each way selects the few facts of its owner with a one-hot AND-OR, then tests its stamp.
  logic [WAYS-1:0]              dead;     // slc_repl adds the valid bit
  logic [WAYS-1:0]              stale;
  logic [WAYS-1:0]              restamp;
  logic [WAYS-1:0][STAMP_W-1:0] way_view;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      logic [PARTS-1:0]   owner;
      logic [STAMP_W-1:0] stamp;
      logic [STAMP_W-1:0] stamp_before;
      logic [EPOCH_W-1:0] owner_view;
      logic [EPOCH_W-1:0] owner_prev;
      logic               owner_decay;
      logic               owner_dead_ok;
      logic               owner_moved;

      stamp         = entries_i[way].key[STAMP_W-1:0];
      stamp_before  = stamp - 1'b1;
      owner_view    = '0;
      owner_prev    = '0;
      owner_decay   = 1'b0;
      owner_dead_ok = 1'b0;
      owner_moved   = 1'b0;
      owner         = PARTS'(1) << entries_i[way].part;
      for (int unsigned part = 0; part < PARTS; part++) begin
        owner_view    |= view[part] & {EPOCH_W{owner[part]}};
        owner_prev    |= walk_prev[part] & {EPOCH_W{owner[part]}};
        owner_decay   |= decay[part] && owner[part];
        owner_dead_ok |= dead_ok[part] && owner[part];
        owner_moved   |= moved[part] && owner[part];
      end

      way_view[way] = owner_view;
      dead[way]     = owner_dead_ok && (stamp_before == owner_view);
      stale[way]    = owner_decay && (stamp != owner_view);
      restamp[way]  = entries_i[way].valid && owner_moved &&
                      (stamp_before == owner_prev);
      if (!HAS_STAMP) begin
        way_view[way] = '0;
        dead[way]     = 1'b0;
        stale[way]    = 1'b0;
        restamp[way]  = 1'b0;
      end
    end
  end

  // FLUSH RANGE BOUNDS
  // The bounds are registered from the held selector. A flush step reaches T3 at least
  // three cycles after the flush starts, so the registers are current by then.
  line_addr_t       base_q;
  line_count_t      range_end_q;
  logic [TAG_W-1:0] base_tag;
  logic [TAG_W-1:0] end_tag;
  logic [LOW_W-1:0] base_low;
  logic [LOW_W-1:0] end_low;
  logic [LOW_W-1:0] base_here;
  logic [LOW_W-1:0] end_here;
  logic             base_low_in;
  logic             end_low_in;

  always_ff @(posedge clk_i) begin
    base_q      <= flush_sel_i.base;
    range_end_q <= range_end(flush_sel_i.base, flush_sel_i.lines);
  end

  assign {base_tag, base_low} = base_q;
  assign {end_tag, end_low}   = range_end_q[LA_W-1:0];

  // A way whose tag equals a bound's tag rebuilds to the line built here, so the set and
  // slice bits are compared once per bound and enter the tag compares as carry in.
  assign base_here   = LOW_W'(line_of(slice_index_i, op_i.set, MAX_TAG_W'(base_tag), SLICE_BITS));
  assign end_here    = LOW_W'(line_of(slice_index_i, op_i.set, MAX_TAG_W'(end_tag), SLICE_BITS));
  assign base_low_in = base_here >= base_low;
  assign end_low_in  = end_here < end_low;

  // FLUSH MATCH
  // Each bound is written as a ripple compare (a majority gate a bit), which maps to fewer
  // cells than a magnitude compare of the tag extended by the carry in.
  logic            flush_step;
  logic [WAYS-1:0] flush_match;

  assign flush_step = (op_i.op == OP_FLUSH) && (flush_sel_i.op != FLUSH_NONE);

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      logic [TAG_W-1:0] line_tag;
      logic             above_base;
      logic             above_end;
      logic             below_end;
      logic             selected;
      line_tag   = TAG_W'(way_tags[way]);
      above_base = base_low_in;
      above_end  = !end_low_in;
      for (int unsigned bit_index = 0; bit_index < TAG_W; bit_index++) begin
        above_base = (line_tag[bit_index] && !base_tag[bit_index]) ||
                     (line_tag[bit_index] && above_base) || (!base_tag[bit_index] && above_base);
        above_end  = (line_tag[bit_index] && !end_tag[bit_index]) ||
                     (line_tag[bit_index] && above_end) || (!end_tag[bit_index] && above_end);
      end
      below_end  = range_end_q[LA_W] || !above_end;
      unique case (flush_sel_i.sel)
        SEL_PART:  selected = entries_i[way].part == flush_sel_i.part;
        SEL_RANGE: selected = above_base && below_end;
        SEL_WAY:   selected = flush_sel_i.ways[way];
        default:   selected = 1'b0;
      endcase
      flush_match[way] = flush_step && entries_i[way].valid && !hazard_i.fill_pending[way] &&
                         selected && (entries_i[way].dirty || (flush_sel_i.op != FLUSH_CLEAN));
    end
  end

  // VICTIM
  logic [WAYS-1:0]  mask;
  logic             victim_found;
  logic [WAYS-1:0]  victim_select;
  logic [WAY_W-1:0] victim_way;

  assign mask = tables_i.entry[op_i.req.part].ways;

  slc_repl u_repl (
    .valid_i        (valid_ways),
    .dead_i         (dead),
    .fill_pending_i (hazard_i.fill_pending),
    .mask_i         (mask),
    .plru_i         (plru_i),
    .found_o        (victim_found),
    .select_o       (victim_select),
    .way_o          (victim_way)
  );

  // YOUNGEST PARKED OP ON THE LINE
  logic [REPLAYS-1:0] youngest_parked;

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
  // Hit and victim fields are picked with one-hot AND-OR selects.
  always_comb begin
    logic [MAX_TAG_W-1:0] victim_tag;
    lookup_o   = '0;
    victim_tag = '0;
    lookup_o.hit = |hit_ways;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (hit_first[way]) begin
        lookup_o.hit_way   |= WAY_W'(way);
        lookup_o.hit_dirty |= entries_i[way].dirty;
        lookup_o.hit_part  |= entries_i[way].part;
      end
      if (victim_select[way]) begin
        lookup_o.victim_valid |= entries_i[way].valid;
        lookup_o.victim_dirty |= entries_i[way].dirty;
        lookup_o.victim_part  |= entries_i[way].part;
        victim_tag            |= way_tags[way];
      end
    end
    lookup_o.mask         = mask;
    lookup_o.can_alloc    = !op_i.req.noalloc && (|mask);
    lookup_o.victim_found = victim_found;
    lookup_o.victim_way   = victim_way;
    lookup_o.victim_line  = line_of(slice_index_i, op_i.set, victim_tag, SLICE_BITS);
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
  `SLC_ASSERT(one_victim_a, valid_i |-> $onehot(victim_select))
  `SLC_ASSERT(flush_bounds_current_a, valid_i && (op_i.op == OP_FLUSH) |->
              (base_q == flush_sel_i.base) &&
              (range_end_q == range_end(flush_sel_i.base, flush_sel_i.lines)))

endmodule
