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
  localparam int unsigned Sizes = 2 ** AXSIZE_W;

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

  // BURST CURSOR
  logic                  cur_valid_q;
  logic [PA_W-1:0]       cur_addr_q;
  logic [AXLEN_W:0]      cur_remaining_q;
  logic [AXSIZE_W-1:0]   cur_size_q;
  axi_burst_e            cur_burst_q;
  logic [11:0]           cur_wrap_q;
  logic [S_ID_W-1:0]     cur_id_q;
  logic [PART_W-1:0]     cur_part_q;
  hint_e                 cur_hint_q;
  logic                  cur_excl_q;
  logic [BurstW-1:0]     cur_index_q;

  logic                  aw_fire;
  logic                  emit;
  logic                  burst_ready;
  logic [BurstW-1:0]     burst_index;
  logic [PA_W-1:0]       split_addr;
  logic [AXLEN_W:0]      split_remaining;
  logic [AXSIZE_W-1:0]   split_size;
  axi_burst_e            split_burst;
  logic [11:0]           split_wrap;
  logic [S_ID_W-1:0]     split_id;
  logic [PART_W-1:0]     split_part;
  hint_e                 split_hint;
  logic                  split_excl;
  logic [BurstW-1:0]     split_index;
  line_addr_t            op_line;
  logic [6:0]            op_count;
  logic                  op_last;
  logic                  split_last;
  logic [AXLEN_W:0]      split_next_remaining;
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

  assign awready_o = enable_i && !cur_valid_q && wop_ready && burst_ready;
  assign aw_fire   = awvalid_i && awready_o;
  assign emit      = cur_valid_q ? wop_ready : aw_fire;

  always_comb begin
    if (cur_valid_q) begin
      split_addr      = cur_addr_q;
      split_remaining = cur_remaining_q;
      split_size      = cur_size_q;
      split_burst     = cur_burst_q;
      split_wrap      = cur_wrap_q;
      split_id        = cur_id_q;
      split_part      = cur_part_q;
      split_hint      = cur_hint_q;
      split_excl      = cur_excl_q;
      split_index     = cur_index_q;
    end else begin
      split_addr      = awaddr_i;
      split_remaining = {1'b0, awlen_i} + 1'b1;
      split_size      = awsize_i;
      split_burst     = axi_burst_e'(awburst_i);
      split_wrap      = slc_port_wrap_mask(awlen_i, awsize_i);
      split_id        = awid_i;
      split_part      = awuser_i[PART_W-1:0];
      split_hint      = slc_port_hint(awuser_i[5:4]);
      split_excl      = slc_port_excl_ok(awlock_i, awaddr_i[11:0], awlen_i, awsize_i, awburst_i);
      split_index     = burst_index;
    end
  end

  // Write ops never wrap inside a line, so each op is assembled in address order.
  slc_port_split #(
    .SPLIT_WRAP (1'b1)
  ) u_split (
    .addr_i           (split_addr),
    .remaining_i      (split_remaining),
    .size_i           (split_size),
    .burst_i          (split_burst),
    .wrap_mask_i      (split_wrap),
    .line_o           (op_line),
    .beat_mask_o      (unused_beat_mask),
    .crit_beat_o      (unused_crit_beat),
    .count_o          (op_count),
    .last_o           (split_last),
    .walk_mask_o      (unused_walk_mask),
    .next_addr_o      (next_addr),
    .next_remaining_o (split_next_remaining)
  );

  // FIRST OP OF A BURST
  // The op cut in the AW handshake cycle gets its rest and last flag from the AW fields with a
  // single add per AxSIZE, and awsize_i only picks the result. The AW inputs arrive late in the
  // cycle, and the general split would put the size decode, a compare, the count mux and a
  // subtract behind them.
  logic [Sizes-1:0][AXLEN_W:0] size_rest;
  logic [Sizes-1:0]            size_last;
  logic [Sizes-1:0]            size_small_wrap;
  logic [5:0]                  aw_index;       // transfer slot of the address in its line
  logic [AXLEN_W-1:0]          aw_above;       // slot count bits above the index
  logic [AXLEN_W-1:0]          wrap_rest;
  logic [AXLEN_W:0]            first_remaining;
  logic                        first_last;

  for (genvar size = 0; size < Sizes; size++) begin : g_first
    if (size < 6) begin : g_in_line
      localparam int unsigned IndexW = 6 - size;  // log2 of the transfers in a line

      logic [AXLEN_W+1:0] line_rest;              // negative when the burst ends in this line

      // AxLEN + 1 + index - 2^IndexW
      assign line_rest = {2'b0, awlen_i} + {{(AXLEN_W + 2 - IndexW){1'b1}}, awaddr_i[5:size]} +
                         1'b1;

      assign size_rest[size]       = line_rest[AXLEN_W:0];
      assign size_last[size]       = line_rest[AXLEN_W+1] || line_rest == '0;
      assign size_small_wrap[size] = slc_port_wrap_mask(awlen_i, AXSIZE_W'(size)) < 12'd64;
    end else if (size == 6) begin : g_line
      // One transfer per line, so a small WRAP op gives the same rest
      assign size_rest[size]       = {1'b0, awlen_i};
      assign size_last[size]       = awlen_i == '0;
      assign size_small_wrap[size] = 1'b0;
    end else begin : g_wide
      // Wider than a line, the split gives an empty op and leaves the whole burst
      assign size_rest[size]       = {1'b0, awlen_i} + 1'b1;
      assign size_last[size]       = 1'b0;
      assign size_small_wrap[size] = 1'b0;
    end
  end

  // A small WRAP op runs to the container end and leaves the slots below the start
  assign aw_index  = awaddr_i[5:0] >> awsize_i;
  assign aw_above  = {AXLEN_W{1'b1}} << (AXSIZE_W'(6) - awsize_i);
  assign wrap_rest = awlen_i & (aw_above | AXLEN_W'(aw_index));

  always_comb begin
    if (awburst_i == BURST_FIXED) begin
      first_remaining = {1'b0, awlen_i};
      first_last      = awlen_i == '0;
    end else if (awburst_i == BURST_WRAP && size_small_wrap[awsize_i]) begin
      first_remaining = {1'b0, wrap_rest};
      first_last      = wrap_rest == '0;
    end else if (size_last[awsize_i]) begin
      first_remaining = '0;
      first_last      = 1'b1;
    end else begin
      first_remaining = size_rest[awsize_i];
      first_last      = 1'b0;
    end
  end

  assign op_last        = cur_valid_q ? split_last : first_last;
  assign next_remaining = cur_valid_q ? split_next_remaining : first_remaining;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (emit) begin
      cur_valid_q <= !op_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      cur_addr_q      <= next_addr;
      cur_remaining_q <= next_remaining;
      cur_size_q      <= split_size;
      cur_burst_q     <= split_burst;
      cur_wrap_q      <= split_wrap;
      cur_id_q        <= split_id;
      cur_part_q      <= split_part;
      cur_hint_q      <= split_hint;
      cur_excl_q      <= split_excl;
      cur_index_q     <= split_index;
    end
  end

  always_comb begin
    wop.line       = op_line;
    wop.slice      = slice_hash(op_line, SLICE_BITS);
    wop.offset     = split_addr[5:0];
    wop.size       = split_size;
    wop.count      = op_count;
    wop.burst_last = op_last;
    wop.burst      = split_index;
    wop.part       = split_part;
    wop.hint       = split_hint;
    wop.excl       = split_excl;
    wop.id         = split_id;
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
  // The beat on wr_o is the RAM output. A beat that is not taken is read again, so the
  // buffer needs no output register.
  logic                  send_valid_q;
  wr_hdr_t               send_hdr_q;
  logic [SLICE_W-1:0]    send_slice_q;
  logic                  send_beat_q;
  logic                  send_last_q;
  logic [LineW-1:0]      send_line_q;
  logic [LineW-1:0]      send_next_q;
  logic                  send_taken;
  logic                  slot_valid;
  logic [WR_SLOT_W-1:0]  slot;
  logic                  first_beat;

  assign send_taken = send_valid_q && wr_ready_i;
  assign send_start = (!send_valid_q || (send_taken && send_last_q)) && sop_valid && slot_valid;
  assign first_beat = !sop_head.beat_mask[0];

  always_comb begin
    ram_re    = 1'b0;
    ram_raddr = {send_line_q, send_beat_q};
    if (send_valid_q && !wr_ready_i) begin
      ram_re = 1'b1;
    end else if (send_taken && !send_last_q) begin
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
      if (send_taken && !send_last_q) begin
        send_beat_q <= 1'b1;
        send_last_q <= 1'b1;
      end else if (send_start) begin
        send_valid_q <= 1'b1;
        send_beat_q  <= first_beat;
        send_last_q  <= (sop_head.beat_mask != 2'b11);
        send_line_q  <= send_next_q;
        send_next_q  <= send_next_q + 1'b1;
      end else if (send_taken) begin
        send_valid_q <= 1'b0;
      end
      lines_used_q <= lines_used_q + wop_done - (send_taken && send_last_q);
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

  always_comb begin
    wr_o.hdr    = send_hdr_q;
    wr_o.beat   = send_beat_q;
    wr_o.last   = send_last_q;
    wr_o.data   = ram_rdata[BEAT_W-1:0];
    wr_o.strb   = ram_rdata[BEAT_W+:BEAT_STRB_W];
    wr_o.poison = ram_rdata[RamW-1-:WORDS_PER_BEAT];
  end

  assign wr_valid_o = send_valid_q;
  assign wr_slice_o = send_slice_q;

  // B RESPONSES
  slc_port_bresp #(
    .BURSTS     (BURSTS),
    .PORT_INDEX (PORT_INDEX)
  ) u_bresp (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .burst_ready_o  (burst_ready),
    .burst_index_o  (burst_index),
    .burst_alloc_i  (aw_fire),
    .burst_id_i     (awid_i),
    .burst_excl_i   (split_excl),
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
  `SLC_ASSERT(wlast_matches_a, w_fire |-> wlast_i == (wop_done && wop_head.burst_last))
  `SLC_ASSERT(wstrb_in_lanes_a, w_fire |-> (wstrb_i & ~lanes) == '0)
  `SLC_ASSERT(sop_no_overflow_a, wop_done |-> sop_ready)
  `SLC_ASSERT(line_count_a, lines_used_q <= LinesCountW'(LINES))
  `SLC_ASSERT(excl_single_op_a, emit && split_excl |-> op_last)
  `SLC_ASSERT(first_op_split_a, aw_fire |-> first_last == split_last &&
                                            first_remaining == split_next_remaining)
  `SLC_ASSERT(send_beats_consecutive_a,
              send_taken && !send_last_q |=> wr_valid_o && wr_o.last)

endmodule
