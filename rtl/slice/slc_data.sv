// Data array of one slice: four banks, write data buffer and the in-order data op queue.
module slc_data
  import slc_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4,
  parameter int unsigned OPQ_DEPTH = 4,
  parameter int unsigned WDB_LINES = WDB_SLOTS
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // COMMITS
  input  commit_t                commit_i,
  output logic                   data_ready_o,

  // WRITE DATA BUFFER
  input  logic                   wdb_we_i,
  input  logic [WDB_W-1:0]       wdb_slot_i,
  input  logic                   wdb_beat_i,
  input  beat_t                  wdb_i,
  output logic                   release_valid_o,
  output logic [WDB_W-1:0]       release_slot_o,
  output logic [PORT_W-1:0]      release_port_o,

  // HIT RESPONSES
  input  logic [NUM_PORTS-1:0]   rsp_room_i,
  output logic                   rsp_reserve_o,
  output logic [PORT_W-1:0]      rsp_reserve_port_o,
  input  logic                   rsp_hold_i,
  output logic                   rsp_valid_o,
  output rd_rsp_t                rsp_o,

  // MSHR LINE BUFFERS
  output logic                   merge_valid_o,
  input  logic                   merge_ready_i,
  output logic [MSHR_W-1:0]      merge_mshr_o,
  output logic                   merge_beat_o,
  output beat_t                  merge_o,
  output logic                   inst_rd_valid_o,
  input  logic                   inst_rd_ready_i,
  output logic [MSHR_W-1:0]      inst_rd_mshr_o,
  output logic                   inst_rd_beat_o,
  input  logic                   inst_rd_data_valid_i,
  input  beat_t                  inst_rd_data_i,

  // WRITE-BACK BUFFERS
  output logic                   wr_valid_o,
  input  logic                   wr_ready_i,
  output logic [WB_W-1:0]        wr_wb_o,
  output logic                   wr_beat_o,
  output beat_t                  wr_o,

  // ERRORS
  output logic                   rcw_valid_o,
  input  logic                   rcw_ready_i,
  output rcw_req_t               rcw_o,
  output err_evt_t               err_evt_o,
  output logic                   idle_o
);

  `include "slc_assert.svh"

  localparam int unsigned BankW = 2;
  localparam int unsigned RowW = SET_W - BankW + WAY_W + BEAT_IDX_W;
  localparam int unsigned WdbEntries = WDB_LINES * BEATS;
  localparam int unsigned WdbAddrW = $clog2(WdbEntries);
  localparam int unsigned WdbLineW = (WDB_LINES > 1) ? $clog2(WDB_LINES) : 1;
  localparam int unsigned OpqCountW = $clog2(OPQ_DEPTH + 1);
  localparam int unsigned TagW = 3;  // entries for the ops between commit and S1, six at most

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
    logic                  excl;
    logic [PORT_W-1:0]     port;
    logic [WDB_W-1:0]      wdb_slot;
    logic [MSHR_W-1:0]     mshr;
    logic [TagW-1:0]       tag;        // entry of the S1 fields in the op RAM
  } data_op_t;

  // Fields used only in S1 wait in a small RAM instead of the queue and stage flops.
  typedef struct packed {
    logic [RB_SLOT_W-1:0]  rb_slot;
    logic [WB_W-1:0]       wb;
    line_addr_t            line;       // line held in the array: the victim's when there is one
  } op_info_t;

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
    op.excl      = record.excl;
    op.port      = record.port;
    op.wdb_slot  = record.wdb_slot;
    op.mshr      = record.mshr;
    unique case (record.outcome)
      OUT_RD_HIT: op.kind = DOP_READ;
      OUT_WR_HIT: begin
        op.kind    = DOP_WRITE;
        op.frees_wdb = 1'b1;
      end
      OUT_WR_MISS_FULL: begin
        op.kind    = DOP_WRITE;
        op.frees_wdb = 1'b1;
        op.victim  = record.victim;
      end
      OUT_WR_MISS_PARTIAL: begin
        op.kind    = DOP_MERGE;
        op.frees_wdb = 1'b1;
        op.victim  = record.victim;
      end
      OUT_WR_MERGE: begin
        op.kind    = DOP_MERGE;
        op.frees_wdb = 1'b1;
      end
      OUT_WR_AROUND: begin
        op.kind    = DOP_AROUND;
        op.frees_wdb = 1'b1;
      end
      OUT_EXCL_FAIL: begin
        op.kind    = DOP_RELEASE;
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
      op.kind    = DOP_NONE;
      op.victim  = 1'b0;
      op.frees_wdb = 1'b0;
      op.scrub   = 1'b0;
    end
    return op;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // SEQUENCER STATE
  logic       victim_done_q;  // victim beats of the head op have issued
  logic       step_q;         // second beat of the current phase
  logic [1:0] inst_sent_q;    // install beats requested from the MSHR
  logic [1:0] inst_got_q;     // install beats written

  // OP QUEUE
  logic [TagW-1:0]      free_tag;
  op_info_t             incoming_info;
  op_info_t             s1_info;
  logic [OpqCountW-1:0] opq_count;
  data_op_t             queued;
  data_op_t             incoming;
  logic                 incoming_valid;
  logic                 opq_push;
  logic                 opq_pop;
  data_op_t             front;
  logic                 front_valid;
  data_op_t             second;
  logic                 front_room;
  logic                 second_room;
  logic                 skip_now;
  logic                 use_second;
  logic                 alt_q;       // the second op is being worked on ahead of the first
  data_op_t             head;
  logic                 head_valid;
  logic                 op_done;
  logic                 uop_go;

  always_comb begin
    incoming     = decode_commit(commit_i);
    incoming.tag = free_tag;
  end

  assign incoming_valid = (incoming.kind != DOP_NONE) || incoming.victim;

  // A commit arriving on an empty queue is worked on in the same cycle, and is only
  // stored when it needs more than that cycle.
  assign front       = (opq_count != '0) ? queued : incoming;
  assign front_valid = (opq_count != '0) || incoming_valid;

  // A hit read waiting for room in its port queue lets a hit read for another port pass.
  // Two reads can swap without changing what either returns.
  always_comb begin
    front_room  = 1'b0;
    second_room = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (front.port == PORT_W'(port)) front_room = rsp_room_i[port];
      if (second.port == PORT_W'(port)) second_room = rsp_room_i[port];
    end
  end

  assign skip_now   = !alt_q && (opq_count >= OpqCountW'(2)) && !step_q && !rsp_hold_i &&
                      (front.kind == DOP_READ) && !front.victim && !front_room &&
                      (second.kind == DOP_READ) && !second.victim && second_room;
  assign use_second = alt_q || skip_now;
  assign head       = use_second ? second : front;
  assign head_valid = use_second || front_valid;
  assign opq_push   = incoming_valid && !((opq_count == '0) && op_done);
  assign opq_pop    = (opq_count != '0) && op_done;

  // Registered so the tag pipeline's hold does not depend on this cycle's commit.
  assign data_ready_o = (opq_count < OpqCountW'(OPQ_DEPTH - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alt_q <= 1'b0;
    end else if (op_done) begin
      alt_q <= 1'b0;
    end else if (use_second && uop_go) begin
      alt_q <= 1'b1;
    end
  end

  slc_data_opq #(
    .T     (data_op_t),
    .DEPTH (OPQ_DEPTH)
  ) u_opq (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (opq_push),
    .push_data_i  (incoming),
    .pop_i        (opq_pop),
    .pop_second_i (use_second),
    .count_o      (opq_count),
    .first_o      (queued),
    .second_o     (second)
  );

  // PIPELINE STATE
  // S0 picks a beat and loads the bank access flops, A is the macro access, S1 takes
  // the word, and W hands the merged beat to the array, which writes it in the cycle
  // after.
  typedef struct packed {
    uop_e                  uop;
    logic                  beat;
    logic                  last;       // last beat of its phase
    logic                  blank;
    logic                  wdb_read;
    logic                  frees_line; // last access of an op that frees its buffer line
    logic                  op_last;    // last access of its op
    logic                  excl;
    logic                  scrub;
    logic [PORT_W-1:0]     port;
    logic [WDB_W-1:0]      wdb_slot;
    logic [MSHR_W-1:0]     mshr;
    logic [SET_W-1:0]      set;
    logic [WAY_W-1:0]      way;
    logic [TagW-1:0]       tag;
  } stage_t;

  logic                  freeze;
  logic                  a_valid_q;
  stage_t                a_q;
  logic                  s1_valid_q;
  stage_t                s1_q;
  logic                  s1_copied;    // victim word held in the write stage
  stage_t                s0_stage;
  logic                  a_writes;
  logic                  s1_writes;

  logic                  write_valid;
  logic [BankW-1:0]      write_bank;
  logic [RowW-1:0]       write_row;
  logic [BEAT_W-1:0]     write_data;
  logic [WORDS_PER_BEAT-1:0] write_poison;

  // UOP SELECTION
  logic             in_victim;
  logic             both_beats;
  logic             main_beat;
  logic             main_last;
  logic             null_step;
  uop_e             uop;
  logic             uop_beat;
  logic             uop_valid;
  logic             uop_bank_read;
  logic             uop_wdb_read;
  logic             uop_blank;
  logic             uop_last_beat;
  logic             uop_done;
  logic [BankW-1:0] head_bank;
  logic [RowW-1:0]  uop_row;
  logic             bank_free;
  logic             port_room;
  logic [WDB_LINES-1:0][BEATS-1:0] wdb_full_q;

  assign in_victim  = head.victim && !victim_done_q;
  assign both_beats = &head.beat_mask;
  assign head_bank  = head.set[BankW-1:0];

  always_comb begin
    main_beat = step_q;
    main_last = step_q;
    null_step = 1'b0;
    unique case (head.kind)
      DOP_READ: begin
        main_beat = both_beats ? (head.crit_beat ^ step_q) : head.beat_mask[1];
        main_last = step_q || !both_beats;
        null_step = (head.beat_mask == '0);
      end
      DOP_WRITE, DOP_MERGE: begin
        main_beat = both_beats ? step_q : head.beat_mask[1];
        main_last = step_q || !both_beats;
        null_step = (head.beat_mask == '0);
      end
      DOP_RELEASE: begin
        main_last = 1'b1;
        null_step = 1'b1;
      end
      default: ;
    endcase
  end

  always_comb begin
    uop           = UOP_READ;
    uop_beat      = main_beat;
    uop_valid     = 1'b0;
    uop_bank_read = 1'b0;
    uop_wdb_read  = 1'b0;
    uop_blank     = 1'b0;
    uop_last_beat = main_last;
    uop_done      = main_last;
    if (in_victim) begin
      uop           = UOP_VICTIM;
      uop_beat      = step_q;
      uop_valid     = 1'b1;
      uop_bank_read = 1'b1;
      uop_last_beat = step_q;
      uop_done      = step_q && (head.kind == DOP_NONE);
    end else if (null_step) begin
      // The line is freed from S1 so that it follows the reads of earlier ops.
      uop       = UOP_FREE;
      uop_valid = head.frees_wdb;
    end else begin
      unique case (head.kind)
        DOP_READ: begin
          uop           = UOP_READ;
          uop_valid     = 1'b1;
          uop_bank_read = 1'b1;
        end
        DOP_WRITE: begin
          uop           = wdb_full_q[WdbLineW'(head.wdb_slot)][main_beat] ? UOP_WRITE : UOP_RMW;
          uop_valid     = 1'b1;
          uop_bank_read = (uop == UOP_RMW);
          uop_wdb_read  = 1'b1;
        end
        DOP_MERGE: begin
          uop          = UOP_MERGE;
          uop_valid    = 1'b1;
          uop_wdb_read = 1'b1;
        end
        DOP_AROUND: begin
          uop          = UOP_AROUND;
          uop_valid    = 1'b1;
          uop_blank    = !head.beat_mask[step_q];
          uop_wdb_read = head.beat_mask[step_q];
        end
        DOP_RCW: begin
          uop           = UOP_RCW;
          uop_valid     = 1'b1;
          uop_bank_read = 1'b1;
        end
        default: uop_done = 1'b0;
      endcase
    end
  end

  assign uop_row = {head.set[SET_W-1:BankW], head.way, uop_beat};

  // BANK HAZARDS
  // A read waits for a write to its row that has not reached the macros. It also stays
  // off the bank of a write in S1 or W, because a read held in A by a stalled S1 must
  // keep its bank.
  assign a_writes  = a_valid_q && (a_q.uop inside {UOP_RMW, UOP_WRITE, UOP_RCW});
  assign s1_writes = s1_valid_q && (s1_q.uop inside {UOP_RMW, UOP_WRITE, UOP_RCW});
  assign bank_free = !(write_valid && (write_bank == head_bank)) &&
                     !(s1_writes && (s1_q.set[BankW-1:0] == head_bank)) &&
                     !(a_writes && (a_q.set == head.set) && (a_q.way == head.way) &&
                       (a_q.beat == uop_beat));

  assign port_room = use_second ? second_room : front_room;

  always_comb begin
    uop_go = head_valid && !freeze && (head.kind != DOP_INSTALL || in_victim);
    if (uop_valid) begin
      if (uop_bank_read && !bank_free) uop_go = 1'b0;
      if (uop == UOP_READ && (!port_room || rsp_hold_i)) uop_go = 1'b0;
    end
  end

  assign rsp_reserve_o      = uop_go && uop_valid && (uop == UOP_READ);
  assign rsp_reserve_port_o = head.port;

  // INSTALL
  logic inst_write;
  logic inst_done;

  // The line buffer is read from the cycle after the install commit, when the MSHR has
  // registered the close.
  assign inst_rd_valid_o = (opq_count != '0) && (head.kind == DOP_INSTALL) && !in_victim &&
                           (inst_sent_q < 2'd2) &&
                           ((inst_sent_q != '0) || (!a_valid_q && !s1_valid_q && !write_valid));
  assign inst_rd_mshr_o  = head.mshr;
  assign inst_rd_beat_o  = inst_sent_q[0];
  assign inst_write      = inst_rd_data_valid_i;
  assign inst_done       = inst_write && (inst_got_q == 2'd1);

  // OP COMPLETION
  always_comb begin
    if (head.kind == DOP_INSTALL && !in_victim) begin
      op_done = head_valid && inst_done;
    end else begin
      op_done = uop_go && uop_done;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_done_q <= 1'b0;
      step_q        <= 1'b0;
      inst_sent_q   <= '0;
      inst_got_q    <= '0;
    end else if (op_done) begin
      victim_done_q <= 1'b0;
      step_q        <= 1'b0;
      inst_sent_q   <= '0;
      inst_got_q    <= '0;
    end else begin
      if (uop_go) begin
        if (in_victim && step_q) begin
          victim_done_q <= 1'b1;
          step_q        <= 1'b0;
        end else begin
          step_q <= 1'b1;
        end
      end
      if (inst_rd_valid_o && inst_rd_ready_i) inst_sent_q <= inst_sent_q + 1'b1;
      if (inst_write) inst_got_q <= inst_got_q + 1'b1;
    end
  end

  // STAGE RECORD
  always_comb begin
    s0_stage          = '0;
    s0_stage.uop      = uop;
    s0_stage.beat     = uop_beat;
    s0_stage.last     = uop_last_beat;
    s0_stage.blank    = uop_blank;
    s0_stage.wdb_read = uop_wdb_read;
    s0_stage.frees_line = uop_done && head.frees_wdb;
    s0_stage.op_last  = uop_done;
    s0_stage.excl     = head.excl;
    s0_stage.scrub    = head.scrub;
    s0_stage.port     = head.port;
    s0_stage.wdb_slot = head.wdb_slot;
    s0_stage.mshr     = head.mshr;
    s0_stage.set      = head.set;
    s0_stage.way      = head.way;
    s0_stage.tag      = head.tag;
  end

  // STAGES A AND S1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q  <= 1'b0;
      s1_valid_q <= 1'b0;
    end else if (!freeze) begin
      a_valid_q  <= uop_go && uop_valid;
      s1_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!freeze && uop_go && uop_valid) a_q <= s0_stage;
    if (!freeze && a_valid_q) s1_q <= a_q;
  end

  // WRITE DATA BUFFER
  // A beat is read in A for S1. While S1 stands still its beat is read again, since
  // the read word is good for one cycle only.
  beat_t             wdb_rdata;
  logic              wdb_re;
  logic [WdbAddrW-1:0] wdb_raddr;

  always_comb begin
    if (freeze) begin
      wdb_re    = s1_q.wdb_read;
      wdb_raddr = WdbAddrW'({s1_q.wdb_slot, s1_q.beat});
    end else begin
      wdb_re    = a_valid_q && a_q.wdb_read;
      wdb_raddr = WdbAddrW'({a_q.wdb_slot, a_q.beat});
    end
  end

  slc_ram_1r1w #(
    .WIDTH ($bits(beat_t)),
    .DEPTH (WdbEntries)
  ) u_wdb (
    .clk_i   (clk_i),
    .we_i    (wdb_we_i),
    .waddr_i (WdbAddrW'({wdb_slot_i, wdb_beat_i})),
    .wdata_i (wdb_i),
    .re_i    (wdb_re),
    .raddr_i (wdb_raddr),
    .rdata_o (wdb_rdata)
  );

  // Full-beat flags pick a plain write over a read-modify-write before the data is read.
  always_ff @(posedge clk_i) begin
    if (wdb_we_i) wdb_full_q[WdbLineW'(wdb_slot_i)][wdb_beat_i] <= &wdb_i.strb;
  end

  // STAGE 1 OUTPUTS
  logic s1_reads_bank;
  logic s1_fire;
  logic s1_fresh;
  logic [BEAT_W-1:0]         read_data;
  logic [WORDS_PER_BEAT-1:0][DATA_CHECK_W-1:0] read_syndrome;
  logic [WORDS_PER_BEAT-1:0] read_ce;
  logic [WORDS_PER_BEAT-1:0] read_ue;
  logic [WORDS_PER_BEAT-1:0] read_poison;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o <= 1'b0;
      release_slot_o  <= '0;
      release_port_o  <= '0;
    end else begin
      release_valid_o <= s1_fire && s1_q.frees_line;
      release_slot_o  <= s1_q.wdb_slot;
      release_port_o  <= s1_q.port;
    end
  end

  assign s1_reads_bank = s1_q.uop inside {UOP_READ, UOP_VICTIM, UOP_RMW, UOP_RCW};
  assign s1_fresh      = s1_valid_q && !s1_copied;

  assign wr_valid_o    = s1_valid_q && (s1_q.uop inside {UOP_VICTIM, UOP_AROUND});
  assign merge_valid_o = s1_valid_q && (s1_q.uop == UOP_MERGE);
  assign freeze        = (wr_valid_o && !wr_ready_i) || (merge_valid_o && !merge_ready_i);
  assign s1_fire       = s1_valid_q && !freeze;

  always_comb begin
    rsp_valid_o = s1_valid_q && (s1_q.uop == UOP_READ);
    rsp_o.port   = s1_q.port;
    rsp_o.slot   = s1_info.rb_slot;
    rsp_o.beat   = s1_q.beat;
    rsp_o.last   = s1_q.last;
    rsp_o.data   = read_data;
    rsp_o.poison = read_poison;
    if (|read_poison) begin
      rsp_o.resp = RESP_SLVERR;
    end else if (s1_q.excl) begin
      rsp_o.resp = RESP_EXOKAY;
    end else begin
      rsp_o.resp = RESP_OKAY;
    end
  end

  always_comb begin
    wr_wb_o   = s1_info.wb;
    wr_beat_o = s1_q.beat;
    wr_o      = wdb_rdata;
    if (s1_q.uop == UOP_VICTIM) begin
      wr_o.data   = s1_copied ? write_data : read_data;
      wr_o.strb   = '1;
      wr_o.poison = s1_copied ? write_poison : read_poison;
    end else if (s1_q.blank) begin
      wr_o = '0;
    end
  end

  assign merge_mshr_o = s1_q.mshr;
  assign merge_beat_o = s1_q.beat;
  assign merge_o      = wdb_rdata;

  // WRITE STAGE
  slc_data_write u_write (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fire_i         (s1_fire),
    .hold_i         (freeze),
    .victim_i       (s1_q.uop == UOP_VICTIM),
    .full_write_i   (s1_q.uop == UOP_WRITE),
    .rmw_i          (s1_q.uop == UOP_RMW),
    .rewrite_i      (s1_q.uop == UOP_RCW),
    .scrub_i        (s1_q.scrub),
    .bank_i         (s1_q.set[BankW-1:0]),
    .row_i          ({s1_q.set[SET_W-1:BankW], s1_q.way, s1_q.beat}),
    .wdb_i          (wdb_rdata),
    .read_data_i    (read_data),
    .read_poison_i  (read_poison),
    .read_ce_i      (read_ce),
    .read_ue_i      (read_ue),
    .inst_write_i   (inst_write),
    .inst_bank_i    (head_bank),
    .inst_row_i     ({head.set[SET_W-1:BankW], head.way, inst_got_q[0]}),
    .inst_data_i    (inst_rd_data_i),
    .write_valid_o  (write_valid),
    .write_bank_o   (write_bank),
    .write_row_o    (write_row),
    .write_data_o   (write_data),
    .write_poison_o (write_poison),
    .copied_o       (s1_copied)
  );

  // BANKS
  logic bank_read;

  assign bank_read = uop_go && uop_bank_read;

  slc_data_array u_array (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .read_i         (bank_read),
    .read_bank_i    (head_bank),
    .read_row_i     (uop_row),
    .hold_i         (freeze),
    .write_i        (write_valid),
    .write_bank_i   (write_bank),
    .write_row_i    (write_row),
    .write_data_i   (write_data),
    .write_poison_i (write_poison),
    .data_o         (read_data),
    .syndrome_o     (read_syndrome),
    .ce_o           (read_ce),
    .ue_o           (read_ue),
    .poison_o       (read_poison)
  );

  // OP FIELDS FOR S1
  // Read like the write data buffer, so the fields are good in every S1 cycle. An op
  // holds its entry until its last beat leaves S1, or until it is done when it has no
  // beat left to issue (an install).
  assign incoming_info.rb_slot = commit_i.rb_slot;
  assign incoming_info.wb      = commit_i.wb;
  assign incoming_info.line    = incoming.victim ? commit_i.victim_line : commit_i.line;

  slc_data_info #(
    .T    (op_info_t),
    .TagW (TagW)
  ) u_info (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_i       (incoming_valid),
    .alloc_data_i  (incoming_info),
    .alloc_tag_o   (free_tag),
    .free_s0_i     (op_done && !(uop_go && uop_valid)),
    .free_s0_tag_i (head.tag),
    .free_s1_i     (s1_fire && s1_q.op_last),
    .free_s1_tag_i (s1_q.tag),
    .read_i        (freeze ? s1_valid_q : a_valid_q),
    .read_tag_i    (freeze ? s1_q.tag : a_q.tag),
    .read_data_o   (s1_info)
  );

  // ERROR EVENTS
  slc_data_err u_err (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .fresh_i      (s1_fresh),
    .fire_i       (s1_fire),
    .reads_bank_i (s1_reads_bank),
    .hit_read_i   (s1_q.uop == UOP_READ),
    .rewrite_i    (s1_q.uop == UOP_RCW),
    .scrub_i      (s1_q.scrub),
    .set_i        (s1_q.set),
    .way_i        (s1_q.way),
    .line_i       (s1_info.line),
    .syndrome_i   (read_syndrome),
    .ce_i         (read_ce),
    .ue_i         (read_ue),
    .rcw_valid_o  (rcw_valid_o),
    .rcw_ready_i  (rcw_ready_i),
    .rcw_o        (rcw_o),
    .err_evt_o    (err_evt_o)
  );

  assign idle_o = !head_valid && !a_valid_q && !s1_valid_q && !write_valid;

  // ASSERTIONS
  `SLC_ASSERT(inst_data_expected_a,
              inst_rd_data_valid_i |-> head_valid && (head.kind == DOP_INSTALL) &&
                                       (inst_got_q < inst_sent_q))
  `SLC_ASSERT(inst_write_alone_a, inst_rd_data_valid_i |-> !a_valid_q && !s1_valid_q)
  `SLC_ASSERT(read_has_room_a, uop_go && uop_valid && (uop == UOP_READ) |-> port_room)
  `SLC_ASSERT(read_never_frozen_a, rsp_valid_o |-> !freeze)
  `SLC_ASSERT(pass_reads_only_a, use_second |-> (front.kind == DOP_READ) && (second.kind == DOP_READ))
  `SLC_ASSERT(read_mask_set_a, head_valid && (head.kind == DOP_READ) |-> head.beat_mask != '0)
  `SLC_ASSERT(wr_stable_a, wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(wr_o))
  `SLC_ASSERT(merge_stable_a, merge_valid_o && !merge_ready_i |=> merge_valid_o && $stable(merge_o))

endmodule
