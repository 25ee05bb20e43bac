// Write path: burst split, W assembly into the line buffer and line op send.
module slc_port_wr
  import slc_pkg::*;
  import slc_port_pkg::*;
#(
  parameter int unsigned DATA_W     = 256,
  parameter int unsigned PORT_INDEX = 0,
  parameter int unsigned SLICE_BITS = 3,
  parameter int unsigned LINES      = 8,   // line buffer depth
  parameter int unsigned BURSTS     = 16,  // write bursts awaiting B
  localparam int unsigned StrbW = DATA_W / 8,
  localparam int unsigned LaneW = DATA_W / 64
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  enable_i,

  // AW, W AND B CHANNELS
  input  logic                  awvalid_i,
  output logic                  awready_o,
  input  logic [S_ID_W-1:0]     awid_i,
  input  logic [PA_W-1:0]       awaddr_i,
  input  logic [AXLEN_W-1:0]    awlen_i,
  input  logic [AXSIZE_W-1:0]   awsize_i,
  input  logic [1:0]            awburst_i,
  input  logic                  awlock_i,
  input  logic [AXUSER_W-1:0]   awuser_i,
  input  logic                  wvalid_i,
  output logic                  wready_o,
  input  logic [DATA_W-1:0]     wdata_i,
  input  logic [StrbW-1:0]      wstrb_i,
  input  logic                  wlast_i,
  input  logic [LaneW-1:0]      wuser_i,
  output logic                  bvalid_o,
  input  logic                  bready_i,
  output logic [S_ID_W-1:0]     bid_o,
  output logic [1:0]            bresp_o,

  // CROSSBAR
  output logic                  wr_valid_o,
  input  logic                  wr_ready_i,
  output wr_beat_t              wr_o,
  output logic [SLICE_W-1:0]    wr_slice_o,
  input  logic                  wr_ack_valid_i,
  input  wr_ack_t               wr_ack_i
);

  `include "slc_assert.svh"

  localparam int unsigned BurstW = $clog2(BURSTS);
  localparam int unsigned LineW = $clog2(LINES);
  localparam int unsigned LinesCountW = $clog2(LINES + 1);
  localparam int unsigned RamW = WORDS_PER_BEAT + BEAT_STRB_W + BEAT_W;
  localparam int unsigned Halves = BEAT_W / DATA_W;
  localparam int unsigned BusOffW = $clog2(StrbW);

  // burst as it enters the split, decoded in the AW cycle
  typedef struct packed {
    logic [PA_W-1:0]      addr;
    logic [AXLEN_W:0]     remaining;
    logic [AXSIZE_W-1:0]  size;
    axi_burst_e           burst;
    logic [11:0]          wrap;
    logic [S_ID_W-1:0]    id;
    logic [PART_W-1:0]    part;
    hint_e                hint;
    logic                 excl;
  } cursor_t;

  // line op waiting for its W data
  typedef struct packed {
    line_addr_t           line;
    logic [SLICE_W-1:0]   slice;
    logic [5:0]           offset;
    logic [AXSIZE_W-1:0]  size;
    logic [6:0]           count;
    logic                 burst_last;
    logic [BurstW-1:0]    burst;
    logic [PART_W-1:0]    part;
    hint_e                hint;
    logic                 excl;
    logic [S_ID_W-1:0]    id;
  } wop_t;

  // line op with its data in the line buffer
  typedef struct packed {
    line_addr_t           line;
    logic [SLICE_W-1:0]   slice;
    logic [BEATS-1:0]     beat_mask;
    logic [BurstW-1:0]    burst;
    logic [PART_W-1:0]    part;
    hint_e                hint;
    logic                 excl;
    logic [S_ID_W-1:0]    id;
  } sop_t;

  // AW REGISTER SLICE
  // The AW inputs arrive with 30% of the period gone, which leaves too little for the split.
  // The burst is decoded on the way in and split from the register slice output.
  cursor_t               aw_in;
  cursor_t               aw;
  logic                  aw_in_ready;
  logic                  aw_valid;
  logic                  aw_pop;

  always_comb begin
    aw_in.addr      = awaddr_i;
    aw_in.remaining = {1'b0, awlen_i} + 1'b1;
    aw_in.size      = awsize_i;
    aw_in.burst     = axi_burst_e'(awburst_i);
    aw_in.wrap      = slc_port_wrap_mask(awlen_i, awsize_i);
    aw_in.id        = awid_i;
    aw_in.part      = awuser_i[PART_W-1:0];
    aw_in.hint      = slc_port_hint(awuser_i[5:4]);
    aw_in.excl      = slc_port_excl_ok(awlock_i, awaddr_i[11:0], awlen_i, awsize_i, awburst_i);
  end

  assign awready_o = enable_i && aw_in_ready;

  slc_port_reg_slice #(
    .T(cursor_t)
  ) u_aw (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (awvalid_i && enable_i),
    .in_ready_o  (aw_in_ready),
    .in_data_i   (aw_in),
    .out_valid_o (aw_valid),
    .out_ready_i (aw_pop),
    .out_data_o  (aw)
  );

  // BURST CURSOR
  logic                  cur_valid_q;
  cursor_t               cur_q;
  logic [BurstW-1:0]     cur_index_q;

  logic                  aw_start;
  logic                  emit;
  logic                  burst_ready;
  logic [BurstW-1:0]     burst_index;
  cursor_t               split;
  logic [BurstW-1:0]     split_index;
  line_addr_t            op_line;
  logic [6:0]            op_count;
  logic                  op_last;
  logic [PA_W-1:0]       next_addr;
  logic [AXLEN_W:0]      next_remaining;
  logic [BEATS-1:0]      unused_beat_mask;
  logic                  unused_crit_beat;
  logic [5:0]            unused_walk_mask;
  logic [1:0]            unused_wop_count;
  logic [LineW:0]        unused_sop_count;

  logic                  wop_ready;
  logic                  wop_valid;
  wop_t                  wop;
  wop_t                  wop_head;
  logic                  wop_done;
  logic                  send_start;

  assign aw_pop   = enable_i && !cur_valid_q && wop_ready && burst_ready;
  assign aw_start = aw_valid && aw_pop;
  assign emit     = cur_valid_q ? wop_ready : aw_start;

  assign split       = cur_valid_q ? cur_q : aw;
  assign split_index = cur_valid_q ? cur_index_q : burst_index;

  // Write ops never wrap inside a line, so each op is assembled in address order.
  slc_port_split #(
    .SPLIT_WRAP(1'b1)
  ) u_split (
    .addr_i           (split.addr),
    .remaining_i      (split.remaining),
    .size_i           (split.size),
    .burst_i          (split.burst),
    .wrap_mask_i      (split.wrap),
    .line_o           (op_line),
    .beat_mask_o      (unused_beat_mask),
    .crit_beat_o      (unused_crit_beat),
    .count_o          (op_count),
    .last_o           (op_last),
    .walk_mask_o      (unused_walk_mask),
    .next_addr_o      (next_addr),
    .next_remaining_o (next_remaining)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (emit) begin
      cur_valid_q <= !op_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      cur_q           <= split;
      cur_q.addr      <= next_addr;
      cur_q.remaining <= next_remaining;
      cur_index_q     <= split_index;
    end
  end

  always_comb begin
    wop.line       = op_line;
    wop.slice      = slice_hash(op_line, SLICE_BITS);
    wop.offset     = split.addr[5:0];
    wop.size       = split.size;
    wop.count      = op_count;
    wop.burst_last = op_last;
    wop.burst      = split_index;
    wop.part       = split.part;
    wop.hint       = split.hint;
    wop.excl       = split.excl;
    wop.id         = split.id;
  end

  slc_fifo #(
    .T     (wop_t),
    .DEPTH (2)
  ) u_wop (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (emit),
    .push_ready_o (wop_ready),
    .push_data_i  (wop),
    .pop_valid_o  (wop_valid),
    .pop_ready_i  (wop_done),
    .pop_data_o   (wop_head),
    .count_o      (unused_wop_count)
  );

  // W ASSEMBLY
  logic                  asm_active_q;
  logic [5:0]            asm_offset_q;
  logic [6:0]            asm_remaining_q;
  logic [LineW-1:0]      asm_line_q;
  logic [BEATS-1:0]      asm_strobed_q;
  logic [BEAT_W-1:0]     acc_data_q;
  logic [BEAT_STRB_W-1:0] acc_strb_q;
  logic [WORDS_PER_BEAT-1:0] acc_poison_q;
  logic [LinesCountW-1:0] lines_used_q;

  logic                  w_fire;
  logic [5:0]            offset;
  logic [6:0]            remaining;
  logic [5:0]            size_mask;
  logic [5:0]            next_offset;
  logic                  beat;
  logic                  flush;
  logic [StrbW-1:0]      lanes;
  logic [StrbW-1:0]      bus_strb;
  logic [BEAT_W-1:0]     in_data;
  logic [BEAT_STRB_W-1:0] in_strb;
  logic [WORDS_PER_BEAT-1:0] in_poison;
  logic [BEAT_W-1:0]     merged_data;
  logic [BEAT_STRB_W-1:0] merged_strb;
  logic [WORDS_PER_BEAT-1:0] merged_poison;
  logic [BEATS-1:0]      strobed;
  logic                  sop_ready;
  logic                  sop_valid;
  sop_t                  sop;
  sop_t                  sop_head;
  logic                  line_free;

  assign line_free = (lines_used_q < LinesCountW'(LINES));
  assign wready_o  = enable_i && wop_valid && line_free;
  assign w_fire    = wvalid_i && wready_o;

  assign offset      = asm_active_q ? asm_offset_q : wop_head.offset;
  assign remaining   = asm_active_q ? asm_remaining_q : wop_head.count;
  assign size_mask   = ~(6'h3F << wop_head.size);
  assign next_offset = (offset & ~size_mask) + (6'd1 << wop_head.size);
  assign beat        = offset[5];
  assign wop_done    = w_fire && (remaining == 7'd1);
  assign flush       = wop_done || (next_offset[5] != beat);

  // byte lanes of the transfer, for the strobe check
  always_comb begin
    for (int lane = 0; lane < StrbW; lane++) begin
      lanes[lane] = ((BusOffW'(lane) & ~BusOffW'(size_mask)) ==
                     (offset[BusOffW-1:0] & ~BusOffW'(size_mask)));
    end
  end

  assign bus_strb = wstrb_i;

  // transfer placed in its 32 B beat
  always_comb begin
    in_data   = {Halves{wdata_i}};
    in_strb   = BEAT_STRB_W'(bus_strb);
    in_poison = WORDS_PER_BEAT'(wuser_i);
    if (Halves > 1 && offset[4]) begin
      in_strb   = BEAT_STRB_W'(bus_strb) << StrbW;
      in_poison = WORDS_PER_BEAT'(wuser_i) << LaneW;
    end
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      in_poison[word] = in_poison[word] && (in_strb[word*8+:8] != '0);
    end
    for (int index = 0; index < BEAT_STRB_W; index++) begin
      merged_data[index*8+:8] = in_strb[index] ? in_data[index*8+:8] : acc_data_q[index*8+:8];
    end
    merged_strb   = acc_strb_q | in_strb;
    merged_poison = acc_poison_q | in_poison;
    strobed       = asm_strobed_q;
    if (flush && (merged_strb != '0)) strobed[beat] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_active_q    <= 1'b0;
      asm_offset_q    <= '0;
      asm_remaining_q <= '0;
      asm_line_q      <= '0;
      asm_strobed_q   <= '0;
      acc_strb_q      <= '0;
      acc_poison_q    <= '0;
    end else if (w_fire) begin
      asm_active_q    <= !wop_done;
      asm_offset_q    <= next_offset;
      asm_remaining_q <= remaining - 7'd1;
      asm_strobed_q   <= wop_done ? '0 : strobed;
      acc_strb_q      <= flush ? '0 : merged_strb;
      acc_poison_q    <= flush ? '0 : merged_poison;
      if (wop_done) asm_line_q <= asm_line_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_fire) acc_data_q <= merged_data;
  end

  // An op with no strobe at all still goes out, with its first beat, so it is acked.
  always_comb begin
    sop.line      = wop_head.line;
    sop.slice     = wop_head.slice;
    sop.beat_mask = (strobed != '0) ? strobed : (wop_head.offset[5] ? 2'b10 : 2'b01);
    sop.burst     = wop_head.burst;
    sop.part      = wop_head.part;
    sop.hint      = wop_head.hint;
    sop.excl      = wop_head.excl;
    sop.id        = wop_head.id;
  end

  slc_fifo #(
    .T     (sop_t),
    .DEPTH (LINES)
  ) u_sop (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (wop_done),
    .push_ready_o (sop_ready),
    .push_data_i  (sop),
    .pop_valid_o  (sop_valid),
    .pop_ready_i  (send_start),
    .pop_data_o   (sop_head),
    .count_o      (unused_sop_count)
  );

  // LINE BUFFER
  logic                  ram_re;
  logic [LineW:0]        ram_raddr;
  logic [RamW-1:0]       ram_rdata;

  slc_ram_1r1w #(
    .WIDTH (RamW),
    .DEPTH (LINES * BEATS)
  ) u_lines (
    .clk_i   (clk_i),
    .we_i    (w_fire && flush),
    .waddr_i ({asm_line_q, beat}),
    .wdata_i ({merged_poison, merged_strb, merged_data}),
    .re_i    (ram_re),
    .raddr_i (ram_raddr),
    .rdata_o (ram_rdata)
  );

  // SEND
  // The RAM is addressed from the send stage's next state, so its read data belongs to the
  // send stage. A beat that cannot move on to the output register is read again, so the send
  // stage holds no data.
  logic                  send_valid_q;
  wr_hdr_t               send_hdr_q;
  logic [SLICE_W-1:0]    send_slice_q;
  logic                  send_beat_q;
  logic                  send_last_q;
  logic [LineW-1:0]      send_line_q;
  logic [LineW-1:0]      send_next_q;
  logic                  out_valid_q;
  wr_beat_t              out_q;
  logic [SLICE_W-1:0]    out_slice_q;
  logic                  out_load;
  logic                  send_move;
  logic                  send_second;
  logic                  slot_valid;
  logic [WR_SLOT_W-1:0]  slot;
  logic                  first_beat;

  assign out_load    = !out_valid_q || wr_ready_i;
  assign send_move   = send_valid_q && out_load;
  assign send_second = send_move && !send_last_q;
  assign send_start  = (!send_valid_q || (send_move && send_last_q)) && sop_valid && slot_valid;
  assign first_beat  = !sop_head.beat_mask[0];

  always_comb begin
    ram_re    = 1'b0;
    ram_raddr = {send_line_q, send_beat_q};
    if (send_valid_q && !out_load) begin
      ram_re = 1'b1;
    end else if (send_second) begin
      ram_re    = 1'b1;
      ram_raddr = {send_line_q, 1'b1};
    end else if (send_start) begin
      ram_re    = 1'b1;
      ram_raddr = {send_next_q, first_beat};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid_q <= 1'b0;
      send_beat_q  <= 1'b0;
      send_last_q  <= 1'b0;
      send_line_q  <= '0;
      send_next_q  <= '0;
      lines_used_q <= '0;
    end else begin
      if (send_second) begin
        send_beat_q <= 1'b1;
        send_last_q <= 1'b1;
      end else if (send_start) begin
        send_valid_q <= 1'b1;
        send_beat_q  <= first_beat;
        send_last_q  <= (sop_head.beat_mask != 2'b11);
        send_line_q  <= send_next_q;
        send_next_q  <= send_next_q + 1'b1;
      end else if (send_move) begin
        send_valid_q <= 1'b0;
      end
      lines_used_q <= lines_used_q + wop_done - (send_move && send_last_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_start) begin
      send_hdr_q.line      <= sop_head.line;
      send_hdr_q.beat_mask <= sop_head.beat_mask;
      send_hdr_q.part      <= sop_head.part;
      send_hdr_q.hint      <= sop_head.hint;
      send_hdr_q.excl      <= sop_head.excl;
      send_hdr_q.port      <= PORT_W'(PORT_INDEX);
      send_hdr_q.id        <= sop_head.id;
      send_hdr_q.slot      <= slot;
      send_slice_q         <= sop_head.slice;
    end
  end

  // OUTPUT STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= send_valid_q;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (send_move) begin
      out_q.hdr    <= send_hdr_q;
      out_q.beat   <= send_beat_q;
      out_q.last   <= send_last_q;
      out_q.data   <= ram_rdata[BEAT_W-1:0];
      out_q.strb   <= ram_rdata[BEAT_W+:BEAT_STRB_W];
      out_q.poison <= ram_rdata[RamW-1-:WORDS_PER_BEAT];
      out_slice_q  <= send_slice_q;
    end
  end

  assign wr_valid_o = out_valid_q;
  assign wr_o       = out_q;
  assign wr_slice_o = out_slice_q;

  // B RESPONSES
  slc_port_bresp #(
    .BURSTS     (BURSTS),
    .PORT_INDEX (PORT_INDEX)
  ) u_bresp (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .burst_ready_o  (burst_ready),
    .burst_index_o  (burst_index),
    .burst_alloc_i  (aw_start),
    .burst_id_i     (aw.id),
    .burst_excl_i   (aw.excl),
    .op_emit_i      (emit),
    .op_burst_i     (split_index),
    .op_last_i      (op_last),
    .slot_valid_o   (slot_valid),
    .slot_o         (slot),
    .slot_alloc_i   (send_start),
    .slot_burst_i   (sop_head.burst),
    .wr_ack_valid_i (wr_ack_valid_i),
    .wr_ack_i       (wr_ack_i),
    .bvalid_o       (bvalid_o),
    .bready_i       (bready_i),
    .bid_o          (bid_o),
    .bresp_o        (bresp_o)
  );

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(wlast_matches_a, w_fire |-> wlast_i == (wop_done && wop_head.burst_last))
  `SLC_ASSERT(wstrb_in_lanes_a, w_fire |-> (wstrb_i & ~lanes) == '0)
  `SLC_ASSERT(sop_no_overflow_a, wop_done |-> sop_ready)
  `SLC_ASSERT(line_count_a, lines_used_q <= LinesCountW'(LINES))
  `SLC_ASSERT(excl_single_op_a, emit && split.excl |-> op_last)
  `SLC_ASSERT(send_beats_consecutive_a,
              wr_valid_o && wr_ready_i && !wr_o.last |=> wr_valid_o && wr_o.last)
  `SLC_ASSERT(second_beat_behind_a, out_valid_q && !out_q.last |-> send_valid_q && send_last_q)
  `SLC_COVER(send_reread_c, send_valid_q && !out_load)
  // verilog_format: on

endmodule
