// T3 lookup of the tag pipeline: tag compare, epoch tests, flush match and victim, and the
// lookup record it keeps for the op in T4.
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
  input  logic                            walked_i,        // the walk step in T4 is of this set
  input  logic [WAYS-1:0]                 restamped_i,     // ways restamped after they were read

  // The op moves from T3 to T4, and the record of its lookup is held until the next move.
  // The tables are thus read once per op, at T3, and its commit uses what was read then.
  input  logic                            move_i,
  output lookup_t                         t4_o,
  output logic                            hit_o            // the op in T3 hits, for the launch
);

  `include "slc_assert.svh"

  localparam int unsigned LOW_W = SET_W + SLICE_BITS;  // line bits under the tag
  localparam int unsigned TAG_W = LA_W - LOW_W;

  logic [WAYS-1:0]                valid_ways;
  logic [WAYS-1:0][MAX_TAG_W-1:0] way_tags;
  logic [WAYS-1:0]                hit_ways;
  logic [WAYS-1:0]                hit_first;
  logic [MAX_TAG_W-1:0]           tag;

  logic [SET_W-1:0]               set;

  // TAG COMPARE
  assign set = op_set(op_i, SLICE_BITS);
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
  // A walk step of set 0 compares the epochs it reads now against E_cur, which the pass it
  // starts turns into E_prev.
  logic [PARTS-1:0][EPOCH_W-1:0] view;
  logic [PARTS-1:0][EPOCH_W-1:0] walk_prev;
  logic [PARTS-1:0][EPOCH_W-1:0] walk_cur;
  logic                          walk;

  assign view = (({1'b0, set} < walk_ptr_i) || walked_i) ? e_cur_i : e_prev_i;
  assign walk = op_i.op == OP_WALK;

  always_comb begin
    if (set == '0) begin
      walk_prev = e_cur_i;
      walk_cur  = tables_i.epoch;
    end else begin
      walk_prev = e_prev_i;
      walk_cur  = e_cur_i;
    end
  end

  // STAMP TESTS PER WAY
  // A line is dead when its owner has decay on and armed and its stamp is one step past the
  // owner's view, (view - stamp) mod 4 = 3. A walk step restamps a line when its owner's
  // epoch moved in this pass and the stamp is one step past the previous epoch. A request that
  // read its set before a walk step of the set restamped it sees those ways with the old stamp
  // under the walked view, where the restamped line is dead exactly when its owner has decay on
  // and armed, so restamped_i needs only the owner's flag. Both tests
  // select the owner's flag and epoch with a one-hot AND-OR. They are kept apart, although
  // only one is needed per op, so that the set-0 epoch compare of a walk step does not sit in
  // front of the victim select, where timing cannot tell that no op uses it. Stale hits are
  // tested at T4 on the hit way alone.
  logic [PARTS-1:0]              dead_flag;
  logic [PARTS-1:0]              moved_flag;
  logic [WAYS-1:0]               dead_test;
  logic [WAYS-1:0]               stamp_test;

  always_comb begin
    for (int unsigned part = 0; part < PARTS; part++) begin
      dead_flag[part]  = tables_i.entry[part].decay && tables_i.armed[part];
      moved_flag[part] = walk_prev[part] != walk_cur[part];
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      logic [PARTS-1:0]   owner;
      logic               owner_dead;
      logic               owner_moved;
      logic [EPOCH_W-1:0] owner_view;
      logic [EPOCH_W-1:0] owner_prev;
      logic [STAMP_W-1:0] stamp;
      owner       = PARTS'(1) << entries_i[way].part;
      owner_dead  = 1'b0;
      owner_moved = 1'b0;
      owner_view  = '0;
      owner_prev  = '0;
      for (int unsigned part = 0; part < PARTS; part++) begin
        owner_dead |= dead_flag[part] && owner[part];
        owner_moved |= moved_flag[part] && owner[part];
        owner_view |= view[part] & {EPOCH_W{owner[part]}};
        owner_prev |= walk_prev[part] & {EPOCH_W{owner[part]}};
      end
      stamp           = entries_i[way].key[STAMP_W-1:0];
      dead_test[way]  = HAS_STAMP && owner_dead &&
                        ((STAMP_W'(stamp - 1'b1) == owner_view) || restamped_i[way]);
      stamp_test[way] = HAS_STAMP && owner_moved && (STAMP_W'(stamp - 1'b1) == owner_prev);
    end
  end

  // FLUSH RANGE BOUNDS
  // The bounds are registered from the held selector. A flush step reaches T3 at least
  // three cycles after the flush starts, so the registers are current by then.
  line_addr_t       base_q;
  line_count_t      range_end_q;
  logic [TAG_W-1:0] base_tag;
  logic [TAG_W:0]   end_tag;      // the end is one bit wider than a line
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
  assign {end_tag, end_low}   = range_end_q;

  // FLUSH MATCH
  // The range test is the package rule, base <= line < base + lines, split at the tag. A
  // way whose tag equals a bound's tag rebuilds to the line built here with that tag, so the
  // set and slice bits are compared once per bound and enter each way's tag compare as its
  // carry in. Where the tags differ, the tags alone decide.
  logic            flush_step;
  logic [WAYS-1:0] flush_match;

  assign base_here   = LOW_W'(line_of(slice_index_i, set, MAX_TAG_W'(base_tag), SLICE_BITS));
  assign end_here    = LOW_W'(line_of(slice_index_i, set, MAX_TAG_W'(end_tag[TAG_W-1:0]),
                                       SLICE_BITS));
  assign base_low_in = not_below(line_count_t'(base_here), line_count_t'(base_low), 1'b1);
  assign end_low_in  = not_below(line_count_t'(end_here), line_count_t'(end_low), 1'b1);
  assign flush_step  = (op_i.op == OP_FLUSH) && (flush_sel_i.op != FLUSH_NONE);

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      line_count_t way_high;   // the way's tag above zero set and slice bits
      logic        selected;
      way_high = line_count_t'({TAG_W'(way_tags[way]), LOW_W'(0)});
      unique case (flush_sel_i.sel)
        SEL_PART:  selected = entries_i[way].part == flush_sel_i.part;
        SEL_RANGE: selected = not_below(way_high, line_count_t'({base_tag, LOW_W'(0)}), base_low_in) &&
                              !not_below(way_high, {end_tag, LOW_W'(0)}, end_low_in);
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
    .dead_i         (dead_test),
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
  lookup_t lookup;
  lookup_t t4_q;

  always_comb begin
    lookup     = '0;
    lookup.hit = |hit_ways;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (hit_first[way]) lookup.hit_way |= WAY_W'(way);
    end
    lookup.mask         = mask;
    lookup.can_alloc    = !op_i.req.noalloc && (|mask);
    lookup.victim_found = victim_found;
    lookup.victim_way   = victim_way;
    lookup.line_wait    = |hazard_i.parked;
    for (int entry = REPLAYS - 1; entry >= 0; entry--) begin
      if (youngest_parked[entry]) lookup.line_entry = REPLAY_W'(entry);
    end
    lookup.plru = plru_i;
    for (int unsigned part = 0; part < PARTS; part++) begin
      lookup.decay[part] = HAS_STAMP && tables_i.entry[part].decay;
    end
    lookup.alloc_stamp  = HAS_STAMP ? view[op_i.req.part] : '0;
    lookup.restamp      = walk ? (stamp_test & valid_ways) : '0;
    lookup.flush_any    = flush_match != '0;
    lookup.flush_more   = (flush_match & (flush_match - 1'b1)) != '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (flush_match[way]) lookup.flush_way = WAY_W'(way);
    end
  end

  always_ff @(posedge clk_i) begin
    if (move_i) t4_q <= lookup;
  end

  assign t4_o  = t4_q;
  assign hit_o = lookup.hit;

  // ASSERTIONS
  // A set still under correction can show a corrupted tag equal to another way's, so a line
  // is checked for one way only when its op leaves T3.
  // verilog_format: off
  `SLC_ASSERT(one_way_per_line_a,
              valid_i && move_i && op_reads_tags(op_i.op) |-> $onehot0(hit_ways))
  `SLC_ASSERT(one_victim_a, valid_i |-> $onehot(victim_select))
  `SLC_ASSERT(flush_bounds_current_a, valid_i && (op_i.op == OP_FLUSH) |->
              (base_q == flush_sel_i.base) &&
              (range_end_q == range_end(flush_sel_i.base, flush_sel_i.lines)))
  // verilog_format: on

endmodule
