// Data op queue and beat sequencer of one slice, from the commit to the S1 stage flops.
module slc_data_seq
  import slc_pkg::*;
  import slc_data_pkg::*;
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
  output logic                   alloc_o,         // the commit takes an op field entry
  output logic                   alloc_victim_o,
  input  logic [DATA_TAG_W-1:0]  alloc_tag_i,
  output logic                   free_o,          // an op is done without a beat in this cycle
  output logic [DATA_TAG_W-1:0]  free_tag_o,

  // FULL BEATS IN THE WRITE DATA BUFFER
  input  logic                   wdb_we_i,
  // verilator lint_off UNUSEDSIGNAL
  // A variant with fewer buffer lines leaves the top slot bits unused.
  input  logic [WDB_W-1:0]       wdb_slot_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                   wdb_beat_i,
  input  logic                   wdb_full_i,

  // HIT RESPONSE ROOM
  input  logic [NUM_PORTS-1:0]   rsp_room_i,
  output logic                   rsp_reserve_o,
  output logic [PORT_W-1:0]      rsp_reserve_port_o,
  input  logic                   rsp_hold_i,

  // INSTALL BEATS FROM THE MSHR LINE BUFFER
  output logic                   inst_rd_valid_o,
  input  logic                   inst_rd_ready_i,
  output logic [MSHR_W-1:0]      inst_rd_mshr_o,
  output logic                   inst_rd_beat_o,
  input  logic                   inst_rd_data_valid_i,
  output logic [DATA_BANK_W-1:0] inst_bank_o,
  output logic [DATA_ROW_W-1:0]  inst_row_o,

  // BANK READS AND WRITES
  output logic                   read_o,
  output logic [DATA_BANK_W-1:0] read_bank_o,
  output logic [DATA_ROW_W-1:0]  read_row_o,
  input  logic                   write_valid_i,
  input  logic [DATA_BANK_W-1:0] write_bank_i,

  // STAGES
  // The write data buffer and the op fields are read in A for S1, and read again for S1
  // while it stands still, because a read word is good for one cycle only.
  input  logic                   freeze_i,
  output logic                   a_valid_o,
  output logic                   wdb_re_o,
  output logic [WDB_W-1:0]       wdb_rslot_o,
  output logic                   wdb_rbeat_o,
  output logic                   info_re_o,
  output logic [DATA_TAG_W-1:0]  info_rtag_o,
  output logic                   s1_valid_o,
  output stage_t                 s1_o,
  output logic                   busy_o
);

  `include "slc_assert.svh"

  localparam int unsigned WdbLineW = (WDB_LINES > 1) ? $clog2(WDB_LINES) : 1;
  localparam int unsigned OpqCountW = $clog2(OPQ_DEPTH + 1);

  // SEQUENCER STATE
  logic       victim_done_q;  // victim beats of the head op have issued
  logic       step_q;         // second beat of the current phase
  logic [1:0] inst_sent_q;    // install beats requested from the MSHR
  logic [1:0] inst_got_q;     // install beats written

  // OP QUEUE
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
    incoming.tag = alloc_tag_i;
  end

  assign incoming_valid = (incoming.kind != DOP_NONE) || incoming.victim;
  assign alloc_o        = incoming_valid;
  assign alloc_victim_o = incoming.victim;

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
  logic   a_valid_q;
  stage_t a_q;
  logic   s1_valid_q;
  stage_t s1_q;
  stage_t s0_stage;
  logic   a_writes;
  logic   s1_writes;

  // UOP SELECTION
  logic                   in_victim;
  logic                   both_beats;
  logic                   main_beat;
  logic                   main_last;
  logic                   null_step;
  uop_e                   uop;
  logic                   uop_beat;
  logic                   uop_valid;
  logic                   uop_bank_read;
  logic                   uop_wdb_read;
  logic                   uop_blank;
  logic                   uop_last_beat;
  logic                   uop_done;
  logic [DATA_BANK_W-1:0] head_bank;
  logic                   bank_free;
  logic                   port_room;
  logic [WDB_LINES-1:0][BEATS-1:0] wdb_full_q;

  assign in_victim  = head.victim && !victim_done_q;
  assign both_beats = &head.beat_mask;
  assign head_bank  = head.set[DATA_BANK_W-1:0];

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

  assign read_row_o  = {head.set[SET_W-1:DATA_BANK_W], head.way, uop_beat};
  assign read_bank_o = head_bank;

  // Full-beat flags pick a plain write over a read-modify-write before the data is read.
  always_ff @(posedge clk_i) begin
    if (wdb_we_i) wdb_full_q[WdbLineW'(wdb_slot_i)][wdb_beat_i] <= wdb_full_i;
  end

  // BANK HAZARDS
  // A read waits for a write to its row that has not reached the macros. It also stays
  // off the bank of a write in S1 or W, because a read held in A by a stalled S1 must
  // keep its bank.
  assign a_writes  = a_valid_q && (a_q.uop inside {UOP_RMW, UOP_WRITE, UOP_RCW});
  assign s1_writes = s1_valid_q && (s1_q.uop inside {UOP_RMW, UOP_WRITE, UOP_RCW});
  assign bank_free = !(write_valid_i && (write_bank_i == head_bank)) &&
                     !(s1_writes && (s1_q.set[DATA_BANK_W-1:0] == head_bank)) &&
                     !(a_writes && (a_q.set == head.set) && (a_q.way == head.way) &&
                       (a_q.beat == uop_beat));

  assign port_room = use_second ? second_room : front_room;

  always_comb begin
    uop_go = head_valid && !freeze_i && (head.kind != DOP_INSTALL || in_victim);
    if (uop_valid) begin
      if (uop_bank_read && !bank_free) uop_go = 1'b0;
      if (uop == UOP_READ && (!port_room || rsp_hold_i)) uop_go = 1'b0;
    end
  end

  assign read_o             = uop_go && uop_bank_read;
  assign rsp_reserve_o      = uop_go && uop_valid && (uop == UOP_READ);
  assign rsp_reserve_port_o = head.port;

  // INSTALL
  logic inst_done;

  // The line buffer is read from the cycle after the install commit, when the MSHR has
  // registered the close.
  assign inst_rd_valid_o = (opq_count != '0) && (head.kind == DOP_INSTALL) && !in_victim &&
                           (inst_sent_q < 2'd2) &&
                           ((inst_sent_q != '0) || (!a_valid_q && !s1_valid_q && !write_valid_i));
  assign inst_rd_mshr_o  = head.mshr;
  assign inst_rd_beat_o  = inst_sent_q[0];
  assign inst_done       = inst_rd_data_valid_i && (inst_got_q == 2'd1);
  assign inst_bank_o     = head_bank;
  assign inst_row_o      = {head.set[SET_W-1:DATA_BANK_W], head.way, inst_got_q[0]};

  // OP COMPLETION
  always_comb begin
    if (head.kind == DOP_INSTALL && !in_victim) begin
      op_done = head_valid && inst_done;
    end else begin
      op_done = uop_go && uop_done;
    end
  end

  assign free_o     = op_done && !(uop_go && uop_valid);
  assign free_tag_o = head.tag;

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
      if (inst_rd_data_valid_i) inst_got_q <= inst_got_q + 1'b1;
    end
  end

  // STAGE RECORD
  always_comb begin
    s0_stage            = '0;
    s0_stage.uop        = uop;
    s0_stage.beat       = uop_beat;
    s0_stage.last       = uop_last_beat;
    s0_stage.blank      = uop_blank;
    s0_stage.wdb_read   = uop_wdb_read;
    s0_stage.frees_line = uop_done && head.frees_wdb;
    s0_stage.op_last    = uop_done;
    s0_stage.port       = head.port;
    s0_stage.wdb_slot   = head.wdb_slot;
    s0_stage.mshr       = head.mshr;
    s0_stage.set        = head.set;
    s0_stage.way        = head.way;
    s0_stage.tag        = head.tag;
  end

  // STAGES A AND S1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q  <= 1'b0;
      s1_valid_q <= 1'b0;
    end else if (!freeze_i) begin
      a_valid_q  <= uop_go && uop_valid;
      s1_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!freeze_i && uop_go && uop_valid) a_q <= s0_stage;
    if (!freeze_i && a_valid_q) s1_q <= a_q;
  end

  assign a_valid_o   = a_valid_q;
  assign wdb_re_o    = freeze_i ? s1_q.wdb_read : (a_valid_q && a_q.wdb_read);
  assign wdb_rslot_o = freeze_i ? s1_q.wdb_slot : a_q.wdb_slot;
  assign wdb_rbeat_o = freeze_i ? s1_q.beat : a_q.beat;
  assign info_re_o   = freeze_i ? s1_valid_q : a_valid_q;
  assign info_rtag_o = freeze_i ? s1_q.tag : a_q.tag;
  assign s1_valid_o = s1_valid_q;
  assign s1_o       = s1_q;
  assign busy_o     = head_valid;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(inst_data_expected_a,
              inst_rd_data_valid_i |-> head_valid && (head.kind == DOP_INSTALL) &&
                                       (inst_got_q < inst_sent_q))
  `SLC_ASSERT(inst_write_alone_a, inst_rd_data_valid_i |-> !a_valid_q && !s1_valid_q)
  `SLC_ASSERT(read_has_room_a, uop_go && uop_valid && (uop == UOP_READ) |-> port_room)
  `SLC_ASSERT(pass_reads_only_a, use_second |-> (front.kind == DOP_READ) && (second.kind == DOP_READ))
  `SLC_ASSERT(read_mask_set_a, head_valid && (head.kind == DOP_READ) |-> head.beat_mask != '0)
  // verilog_format: on

endmodule
