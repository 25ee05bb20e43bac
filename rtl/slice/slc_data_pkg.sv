// Op, beat and field records shared by the parts of the data unit.
package slc_data_pkg;

  import slc_pkg::*;

  localparam int unsigned DATA_BANK_W = 2;
  localparam int unsigned DATA_ROW_W = SET_W - DATA_BANK_W + WAY_W + BEAT_IDX_W;
  localparam int unsigned DATA_PART_ROW_W = 11;  // 2048 rows, one macro deep
  localparam int unsigned DATA_PART_W = DATA_ROW_W - DATA_PART_ROW_W;
  localparam int unsigned DATA_TAG_W = 4;  // entries for the ops between commit and S1, nine at most

  // OP RECORD
  typedef enum logic [2:0] {
    DOP_NONE    = 3'd0,  // victim read only
    DOP_READ    = 3'd1,
    DOP_WRITE   = 3'd2,
    DOP_MERGE   = 3'd3,
    DOP_AROUND  = 3'd4,
    DOP_INSTALL = 3'd5,
    DOP_RCW     = 3'd6,
    DOP_RELEASE = 3'd7
  } dop_e;

  typedef struct packed {
    dop_e                  kind;
    logic                  victim;
    logic                  frees_wdb;
    logic                  scrub;      // walker scrub, a rewrite that also repairs and logs
    logic [SET_W-1:0]      set;
    logic [WAY_W-1:0]      way;
    logic [BEATS-1:0]      beat_mask;
    logic                  crit_beat;
    logic [PORT_W-1:0]     port;
    logic [WDB_W-1:0]      wdb_slot;
    logic [MSHR_W-1:0]     mshr;
    logic [DATA_TAG_W-1:0] tag;        // entry of the S1 fields in the op RAM
  } data_op_t;

  // Fields used only in S1 wait in a small RAM instead of the queue and stage flops.
  typedef struct packed {
    logic                  excl;
    logic [RB_SLOT_W-1:0]  rb_slot;
    logic [WB_W-1:0]       wb;
    line_addr_t            line;       // line held in the array: the victim's when there is one
  } op_info_t;

  // BEAT RECORD
  typedef enum logic [2:0] {
    UOP_READ   = 3'd0,
    UOP_VICTIM = 3'd1,
    UOP_RMW    = 3'd2,
    UOP_WRITE  = 3'd3,
    UOP_MERGE  = 3'd4,
    UOP_AROUND = 3'd5,
    UOP_RCW    = 3'd6,
    UOP_FREE   = 3'd7   // frees the buffer line, no access
  } uop_e;

  typedef struct packed {
    uop_e                  uop;
    logic                  beat;
    logic                  last;       // last beat of its phase
    logic                  blank;
    logic                  wdb_read;
    logic                  frees_line; // last access of an op that frees its buffer line
    logic                  op_last;    // last access of its op
    logic                  scrub;
    logic                  quiet;      // read ahead of an older rewrite or scrub of its row
    logic                  quiet_ue;   // that op leaves no uncorrectable word in the row
    logic [PORT_W-1:0]     port;
    logic [WDB_W-1:0]      wdb_slot;
    logic [MSHR_W-1:0]     mshr;
    logic [SET_W-1:0]      set;
    logic [WAY_W-1:0]      way;
    logic [DATA_TAG_W-1:0] tag;
  } stage_t;

  // COMMIT DECODE
  // verilator lint_off UNUSEDSIGNAL
  // Tag-side fields of the commit are not needed here.
  function automatic data_op_t decode_commit(commit_t record);
    data_op_t op;
    op           = '0;
    op.kind      = DOP_NONE;
    op.set       = record.set;
    op.way       = record.way;
    op.beat_mask = record.beat_mask;
    op.crit_beat = record.crit_beat;
    op.port      = record.port;
    op.wdb_slot  = record.wdb_slot;
    op.mshr      = record.mshr;
    unique case (record.outcome)
      OUT_RD_HIT: op.kind = DOP_READ;
      OUT_WR_HIT: begin
        op.kind      = DOP_WRITE;
        op.frees_wdb = 1'b1;
      end
      OUT_WR_MISS_FULL: begin
        op.kind      = DOP_WRITE;
        op.frees_wdb = 1'b1;
        op.victim    = record.victim;
      end
      OUT_WR_MISS_PARTIAL: begin
        op.kind      = DOP_MERGE;
        op.frees_wdb = 1'b1;
        op.victim    = record.victim;
      end
      OUT_WR_MERGE: begin
        op.kind      = DOP_MERGE;
        op.frees_wdb = 1'b1;
      end
      OUT_WR_AROUND: begin
        op.kind      = DOP_AROUND;
        op.frees_wdb = 1'b1;
      end
      OUT_EXCL_FAIL: begin
        op.kind      = DOP_RELEASE;
        op.frees_wdb = 1'b1;
      end
      OUT_RD_MISS, OUT_FLUSH_CLEAN, OUT_FLUSH_INV: op.victim = record.victim;
      OUT_INSTALL: op.kind = DOP_INSTALL;
      OUT_RCW: op.kind = DOP_RCW;
      OUT_WALK: begin
        if (record.scrub) begin
          op.kind  = DOP_RCW;
          op.scrub = 1'b1;
        end
      end
      default: ;
    endcase
    if (!record.valid) begin
      op.kind      = DOP_NONE;
      op.victim    = 1'b0;
      op.frees_wdb = 1'b0;
      op.scrub     = 1'b0;
    end
    return op;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
