// Commit record, write ack and events of the tag pipeline, registered after the commit.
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

  // Op committing in T4
  input  logic                fire_i,
  // Stage records are shared with the pipe, and the outputs take only some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_op_t            op_i,
  input  decision_t           decision_i,
  input  tag_entry_t          focus_entry_i,  // entry of the scrub or flush way as read
  /* verilator lint_on UNUSEDSIGNAL */
  input  req_fields_t         fields_i,       // request fields of the op, from the table
  input  tag_err_t            tag_err_i,

  output commit_t             commit_o,
  output logic                ack_valid_o,
  output wr_ack_t             ack_o,
  output occ_evt_t            occ_evt_o,
  output err_evt_t            err_evt_o
);

  // Every field of the record and of the ack leaves a flop.
  typedef struct packed {
    op_e                   op;
    outcome_e              outcome;
    line_addr_t            line;
    logic [SET_W-1:0]      set;
    logic [WAY_W-1:0]      way;
    logic [PART_W-1:0]     part;
    logic                  excl;
    logic [WDB_W-1:0]      wdb_slot;
    logic [MSHR_W-1:0]     mshr;
    logic                  victim;
    line_addr_t            victim_line;
    logic [WB_W-1:0]       wb;
    axi_resp_e             ack_resp;
    logic                  again;
    logic                  scrub;
    req_fields_t           fields;
  } record_t;

  logic      commit_valid_q;
  record_t   record_q;
  logic      ack_valid_q;
  occ_evt_t  occ_evt_q;
  logic      err_valid_q;
  err_evt_t  err_evt_q;

  logic [SET_W-1:0] set;

  assign set = op_set(op_i, SLICE_BITS);

  // LINE OF THE FOCUS WAY
  // The scrubbed line of a walk step, the processed line of a flush step, the victim of a
  // miss
  logic [MAX_TAG_W-1:0] step_key;
  line_addr_t           step_line;
  logic                 step_names_line;
  line_addr_t           line;
  line_addr_t           victim_line;
  logic [PART_W-1:0]    part;

  assign step_key        = focus_entry_i.key;
  assign step_line       = line_of(slice_index_i, set, key_tag(step_key, HAS_STAMP), SLICE_BITS);
  assign step_names_line = decision_i.scrub ||
                           (decision_i.outcome inside {OUT_FLUSH_CLEAN, OUT_FLUSH_INV});

  assign line        = step_names_line ? step_line : op_i.req.line;
  assign victim_line = step_line;
  assign part        = (op_i.op == OP_FLUSH) ? decision_i.part : op_i.req.part;

  // VALIDS AND EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      ack_valid_q    <= 1'b0;
      occ_evt_q      <= '0;
      err_valid_q    <= 1'b0;
    end else begin
      commit_valid_q <= fire_i;
      ack_valid_q    <= fire_i && decision_i.ack;
      err_valid_q    <= fire_i && (tag_err_i.ce || tag_err_i.ue);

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
  // The records load in every cycle, because every reader takes them only with their valid.
  // Synthesis would otherwise merge the output flops with equal ones inside, such as the PLRU
  // write address, which load the RAM pins of the whole set store.
  (* keep *)
  always_ff @(posedge clk_i) begin
    record_q.op          <= op_i.op;
    record_q.outcome     <= decision_i.outcome;
    record_q.line        <= line;
    record_q.set         <= set;
    record_q.way         <= decision_i.way;
    record_q.part        <= part;
    record_q.excl        <= op_i.req.excl;
    record_q.wdb_slot    <= WDB_W'(op_i.req.slot);
    record_q.mshr        <= decision_i.mshr;
    record_q.victim      <= decision_i.victim;
    record_q.victim_line <= victim_line;
    record_q.wb          <= decision_i.wb;
    record_q.ack_resp    <= decision_i.ack_resp;
    record_q.again       <= decision_i.again;
    record_q.scrub       <= decision_i.scrub;
    record_q.fields      <= fields_i;
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    err_evt_q <= '{
      valid: 1'b1,
      kind: tag_err_i.ue ? ERR_TAG_UE : ERR_TAG_CE,
      set: set,
      way: tag_err_i.way,
      line: '0,
      syndrome: 8'(tag_err_i.syndrome)
    };
  end

  always_comb begin
    commit_o = '{
      valid:       commit_valid_q,
      op:          record_q.op,
      outcome:     record_q.outcome,
      line:        record_q.line,
      set:         record_q.set,
      way:         record_q.way,
      part:        record_q.part,
      hint:        record_q.fields.hint,
      excl:        record_q.excl,
      beat_mask:   record_q.fields.beat_mask,
      crit_beat:   record_q.fields.crit_beat,
      port:        record_q.fields.port,
      id:          record_q.fields.id,
      rb_slot:     record_q.fields.rb_slot,
      wr_slot:     record_q.fields.wr_slot,
      wdb_slot:    record_q.wdb_slot,
      mshr:        record_q.mshr,
      victim:      record_q.victim,
      victim_line: record_q.victim_line,
      wb:          record_q.wb,
      ack_resp:    record_q.ack_resp,
      again:       record_q.again,
      scrub:       record_q.scrub
    };
    err_evt_o       = err_evt_q;
    err_evt_o.valid = err_valid_q;
  end

  assign ack_valid_o = ack_valid_q;
  assign ack_o = '{
      port: record_q.fields.port,
      slot: record_q.fields.wr_slot,
      resp: record_q.ack_resp
    };
  assign occ_evt_o   = occ_evt_q;

endmodule
