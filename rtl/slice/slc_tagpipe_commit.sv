// Registered commit record, write ack, events and trace of the tag pipeline.
module slc_tagpipe_commit
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
#(
  parameter int unsigned SLICE_BITS = 3,
  parameter bit          HAS_STAMP  = 1'b1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [SLICE_W-1:0]  slice_index_i,
  input  logic [CYCLE_W-1:0]  cycle_i,

  // Op committing in T4
  input  logic                fire_i,
  // Stage records are shared with the pipe, and the outputs take only some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_op_t            op_i,
  input  decision_t           decision_i,
  input  lookup_t             lookup_i,
  input  tag_entry_t          focus_entry_i,  // entry of the scrub or flush way as read
  input  tag_entry_t          way_entry_i,    // entry left in the decided way
  /* verilator lint_on UNUSEDSIGNAL */
  input  tag_err_t            tag_err_i,

  output commit_t             commit_o,
  output logic                ack_valid_o,
  output wr_ack_t             ack_o,
  output occ_evt_t            occ_evt_o,
  output err_evt_t            err_evt_o,
  output trace_t              trace_o
);

  logic     commit_valid_q;
  commit_t  commit_q;
  logic     ack_valid_q;
  wr_ack_t  ack_q;
  occ_evt_t occ_evt_q;
  logic     err_valid_q;
  err_evt_t err_evt_q;
  logic     trace_valid_q;
  trace_t   trace_q;

  // LINE OF A WALK OR FLUSH STEP
  logic [MAX_TAG_W-1:0] step_key;
  line_addr_t           step_line;
  logic                 step_names_line;
  logic                 names_way;
  line_addr_t           line;
  line_addr_t           victim_line;
  logic [PART_W-1:0]    part;

  assign step_key        = focus_entry_i.key;
  assign step_line       = line_of(slice_index_i, op_i.set, key_tag(step_key, HAS_STAMP),
                                   SLICE_BITS);
  assign step_names_line = decision_i.scrub ||
                           (decision_i.outcome inside {OUT_FLUSH_CLEAN, OUT_FLUSH_INV});
  assign names_way       = decision_i.outcome inside {OUT_RD_HIT, OUT_WR_HIT, OUT_RD_MISS,
                                                      OUT_WR_MISS_FULL, OUT_WR_MISS_PARTIAL,
                                                      OUT_RD_MERGE, OUT_WR_MERGE, OUT_INSTALL,
                                                      OUT_RCW, OUT_FLUSH_CLEAN} ||
                           decision_i.scrub;

  assign line        = step_names_line ? step_line : op_i.req.line;
  assign victim_line = (op_i.op == OP_FLUSH) ? (step_names_line ? step_line : '0) :
                       lookup_i.victim_line;
  assign part        = (op_i.op == OP_FLUSH) ? decision_i.part : op_i.req.part;

  // VALIDS AND EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      ack_valid_q    <= 1'b0;
      occ_evt_q      <= '0;
      err_valid_q    <= 1'b0;
      trace_valid_q  <= 1'b0;
    end else begin
      commit_valid_q <= fire_i;
      ack_valid_q    <= fire_i && decision_i.ack;
      err_valid_q    <= fire_i && (tag_err_i.ce || tag_err_i.ue);
      trace_valid_q  <= fire_i;

      occ_evt_q.install      <= fire_i && decision_i.ev_install;
      occ_evt_q.install_part <= op_i.req.part;
      occ_evt_q.remove       <= fire_i && decision_i.ev_remove;
      occ_evt_q.remove_part  <= decision_i.remove_part;
      occ_evt_q.rd_hit       <= fire_i && decision_i.ev_rd_hit;
      occ_evt_q.rd_hit_part  <= op_i.req.part;
      occ_evt_q.rd_miss      <= fire_i && decision_i.ev_rd_miss;
      occ_evt_q.rd_miss_part <= op_i.req.part;
      occ_evt_q.inexact      <= fire_i && tag_err_i.ue;
    end
  end

  // RECORDS
  always_ff @(posedge clk_i) begin
    if (fire_i) begin
      commit_q.valid       <= 1'b1;
      commit_q.op          <= op_i.op;
      commit_q.outcome     <= decision_i.outcome;
      commit_q.line        <= line;
      commit_q.set         <= op_i.set;
      commit_q.way         <= decision_i.way;
      commit_q.part        <= part;
      commit_q.hint        <= op_i.req.hint;
      commit_q.excl        <= op_i.req.excl;
      commit_q.beat_mask   <= op_i.req.beat_mask;
      commit_q.crit_beat   <= op_i.req.crit_beat;
      commit_q.port        <= op_i.req.port;
      commit_q.id          <= op_i.req.id;
      commit_q.rb_slot     <= op_i.req.rb_slot;
      commit_q.wr_slot     <= op_i.req.wr_slot;
      commit_q.wdb_slot    <= op_i.req.wdb_slot;
      commit_q.mshr        <= decision_i.mshr;
      commit_q.victim      <= decision_i.victim;
      commit_q.victim_line <= victim_line;
      commit_q.wb          <= decision_i.wb;
      commit_q.ack_resp    <= decision_i.ack_resp;
      commit_q.again       <= decision_i.again;
      commit_q.scrub       <= decision_i.scrub;

      ack_q.port <= op_i.req.port;
      ack_q.slot <= op_i.req.wr_slot;
      ack_q.resp <= decision_i.ack_resp;

      err_evt_q.valid    <= 1'b1;
      err_evt_q.kind     <= tag_err_i.ue ? ERR_TAG_UE : ERR_TAG_CE;
      err_evt_q.set      <= op_i.set;
      err_evt_q.way      <= tag_err_i.way;
      err_evt_q.line     <= '0;
      err_evt_q.syndrome <= 8'(tag_err_i.syndrome);
    end
  end

  // The trace record has no load enable. Only verification reads it, and only with its valid.
  always_ff @(posedge clk_i) begin
    trace_q.valid        <= 1'b1;
    trace_q.cycle        <= cycle_i;
    trace_q.slice        <= slice_index_i;
    trace_q.op           <= op_i.op;
    trace_q.outcome      <= decision_i.outcome;
    trace_q.line         <= line;
    trace_q.set          <= op_i.set;
    trace_q.way          <= decision_i.way;
    trace_q.part         <= part;
    trace_q.hint         <= op_i.req.hint;
    trace_q.excl         <= op_i.req.excl;
    trace_q.port         <= op_i.req.port;
    trace_q.id           <= op_i.req.id;
    trace_q.victim_valid <= decision_i.evict;
    trace_q.victim_dirty <= decision_i.victim;
    trace_q.victim_line  <= victim_line;
    trace_q.victim_part  <= (op_i.op == OP_FLUSH) ? decision_i.part : lookup_i.victim_part;
    trace_q.tbl_version  <= lookup_i.version;
    trace_q.epochs       <= lookup_i.epochs;
    trace_q.armed        <= lookup_i.armed;
    trace_q.stamp        <= (HAS_STAMP && names_way && way_entry_i.valid) ?
                            way_entry_i.key[STAMP_W-1:0] : '0;
    trace_q.again        <= decision_i.again;
    trace_q.scrub        <= decision_i.scrub;
  end

  always_comb begin
    commit_o        = commit_q;
    commit_o.valid  = commit_valid_q;
    err_evt_o       = err_evt_q;
    err_evt_o.valid = err_valid_q;
    trace_o         = trace_q;
    trace_o.valid   = trace_valid_q;
  end

  assign ack_valid_o = ack_valid_q;
  assign ack_o       = ack_q;
  assign occ_evt_o   = occ_evt_q;

endmodule
