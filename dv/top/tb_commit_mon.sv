// Commit monitor: the bench's record of every commit of a slice, built from the signals of
// the tag pipeline's commit point. It is bound into every slc_tagpipe instance, so the RTL
// carries no trace port and no cycle counter.

// COMMIT TRACE RECORD
package tb_trace_pkg;
  import slc_pkg::*;

  localparam int unsigned CYCLE_W = 32;

  typedef struct packed {
    logic                  valid;
    logic [CYCLE_W-1:0]    cycle;
    logic [SLICE_W-1:0]    slice;
    op_e                   op;
    outcome_e              outcome;
    line_addr_t            line;
    logic [SET_W-1:0]      set;
    logic [WAY_W-1:0]      way;
    logic [PART_W-1:0]     part;
    hint_e                 hint;
    logic                  excl;
    logic [PORT_W-1:0]     port;
    logic [S_ID_W-1:0]     id;
    logic                  victim_valid;
    logic                  victim_dirty;
    line_addr_t            victim_line;
    logic [PART_W-1:0]     victim_part;
    logic [TBL_VER_W-1:0]  tbl_version;
    logic [PARTS-1:0][EPOCH_W-1:0] epochs;  // global epochs read at T3
    logic [PARTS-1:0]      armed;           // armed flags read at T3
    logic [STAMP_W-1:0]    stamp;           // stamp left in way (slc8)
    logic                  again;
    logic                  scrub;
  } trace_t;

  // Longest stay of an op in T4, from its T3 read to its commit, per slice
  longint t3_commit_longest[8];

  // Last R beats at the request ports, drained by the reference model
  typedef struct {
    int     port;
    int     id;
    longint cycle;
  } rlast_t;

  rlast_t rlast_seen[$];

endpackage

// MONITOR
// The record of a commit appears in the cycle after it, together with the commit record
// that the slice sends to its data path, MSHRs and write-back entries. Most fields are
// taken from that record. The rest are sampled at the commit: whether a valid line was
// evicted and its owner, and the stamp left in the way. The partition tables are sampled
// when the op moves from T3 to T4, in the cycle in which the lookup reads them.
module tb_commit_mon
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
  import tb_trace_pkg::*;
#(
  parameter bit HAS_STAMP = 1'b1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [SLICE_W-1:0]  slice_index_i,
  input  logic                t3_move_i,
  input  part_tables_t        tables_i,
  input  logic                fire_i,
  input  decision_t           decision_i,
  input  logic [WAYS-1:0]     restamp_i,      // ways a walk step restamps
  input  logic [WAY_W-1:0]    focus_way_i,
  input  tag_entry_t          focus_entry_i,
  input  commit_t             commit_i        // registered, one cycle after the commit
);

  trace_t                        record;

  logic [CYCLE_W-1:0]            cycle_q;
  logic [CYCLE_W-1:0]            t4_move_cycle_q;
  logic [TBL_VER_W-1:0]          t4_version_q;
  logic [PARTS-1:0][EPOCH_W-1:0] t4_epochs_q;
  logic [PARTS-1:0]              t4_armed_q;
  logic                          evict_q;
  logic [PART_W-1:0]             victim_part_q;
  logic [STAMP_W-1:0]            stamp_q;
  logic [CYCLE_W-1:0]            commit_cycle_q;
  logic [TBL_VER_W-1:0]          version_q;
  logic [PARTS-1:0][EPOCH_W-1:0] epochs_q;
  logic [PARTS-1:0]              armed_q;
  tag_entry_t                    way_entry;
  logic                          names_way;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle_q <= '0;
    else cycle_q <= cycle_q + 1'b1;
  end

  // Tables read by the op now moving into T4
  always_ff @(posedge clk_i) begin
    if (t3_move_i) begin
      t4_move_cycle_q <= cycle_q;
      t4_version_q <= tables_i.version;
      t4_epochs_q  <= HAS_STAMP ? tables_i.epoch : '0;
      t4_armed_q   <= HAS_STAMP ? tables_i.armed : '0;
    end
  end

  // Entry left in the decided way
  always_comb begin
    way_entry = focus_entry_i;
    if (decision_i.restamp && restamp_i[focus_way_i]) begin
      way_entry.key[STAMP_W-1:0] = focus_entry_i.key[STAMP_W-1:0] + 1'b1;
    end
    if (decision_i.entry_write) way_entry = decision_i.new_entry;
  end

  assign names_way = decision_i.outcome inside {OUT_RD_HIT, OUT_WR_HIT, OUT_RD_MISS,
                                                OUT_WR_MISS_FULL, OUT_WR_MISS_PARTIAL,
                                                OUT_RD_MERGE, OUT_WR_MERGE, OUT_INSTALL,
                                                OUT_RCW, OUT_FLUSH_CLEAN} ||
                     decision_i.scrub;

  // A valid victim and a line dropped by a flush step are both removals, so the removed
  // owner is the victim's partition.
  always @(posedge clk_i) begin
    if (rst_ni && fire_i && longint'(cycle_q - t4_move_cycle_q) > t3_commit_longest[slice_index_i]) begin
      t3_commit_longest[slice_index_i] = longint'(cycle_q - t4_move_cycle_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_i) begin
      commit_cycle_q <= cycle_q;
      evict_q       <= decision_i.evict;
      victim_part_q <= decision_i.remove_part;
      stamp_q       <= (HAS_STAMP && names_way && way_entry.valid) ? way_entry.key[STAMP_W-1:0] :
                                                                     '0;
      version_q     <= t4_version_q;
      epochs_q      <= t4_epochs_q;
      armed_q       <= t4_armed_q;
    end
  end

  always_comb begin
    record              = '0;
    record.valid        = commit_i.valid;
    record.cycle        = commit_cycle_q;
    record.slice        = slice_index_i;
    record.op           = commit_i.op;
    record.outcome      = commit_i.outcome;
    record.line         = commit_i.line;
    record.set          = commit_i.set;
    record.way          = commit_i.way;
    record.part         = commit_i.part;
    record.hint         = commit_i.hint;
    record.excl         = commit_i.excl;
    record.port         = commit_i.port;
    record.id           = commit_i.id;
    record.victim_valid = evict_q;
    record.victim_dirty = commit_i.victim;
    record.victim_line  = commit_i.victim_line;
    record.victim_part  = victim_part_q;
    record.tbl_version  = version_q;
    record.epochs       = epochs_q;
    record.armed        = armed_q;
    record.stamp        = stamp_q;
    record.again        = commit_i.again;
    record.scrub        = commit_i.scrub;
  end

endmodule

// Every tag pipeline of the design under test carries a monitor.
bind slc_tagpipe tb_commit_mon #(
  .HAS_STAMP(HAS_STAMP)
) u_commit_mon (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .slice_index_i (slice_index_i),
  .t3_move_i     (t3_move),
  .tables_i      (tables_i),
  .fire_i        (commit_fire),
  .decision_i    (decision),
  .restamp_i     (t4_lookup.restamp),
  .focus_way_i   (focus_way),
  .focus_entry_i (focus_entry),
  .commit_i      (commit_o)
);
