// Read return buffer with per-ID ordering and the R channel.
module slc_port_rob
  import slc_pkg::*;
#(
  parameter int unsigned DATA_W     = 256,
  parameter int unsigned PORT_INDEX = 0,
  localparam int unsigned LaneW = DATA_W / 64
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // SLOT ALLOCATION
  output logic                  free_valid_o,
  output logic [RB_SLOT_W-1:0]  free_slot_o,
  input  logic                  alloc_i,
  input  logic [S_ID_W-1:0]     alloc_id_i,
  input  logic [5:0]            alloc_offset_i,
  input  logic [AXSIZE_W-1:0]   alloc_size_i,
  input  logic [6:0]            alloc_count_i,
  input  logic [5:0]            alloc_walk_i,
  input  logic                  alloc_last_i,
  input  logic [BEATS-1:0]      alloc_mask_i,

  // RESPONSES FROM THE CROSSBAR
  input  logic                  rd_rsp_valid_i,
  input  rd_rsp_t               rd_rsp_i,

  // R CHANNEL
  output logic                  rvalid_o,
  input  logic                  rready_i,
  output logic [S_ID_W-1:0]     rid_o,
  output logic [DATA_W-1:0]     rdata_o,
  output logic [1:0]            rresp_o,
  output logic                  rlast_o,
  output logic [LaneW-1:0]      ruser_o
);

  `include "slc_assert.svh"

  localparam int unsigned Slots = RB_SLOTS;
  localparam int unsigned Ids = 2 ** S_ID_W;
  localparam int unsigned RamW = 2 + WORDS_PER_BEAT + BEAT_W;
  localparam int unsigned RamDepth = Slots * BEATS;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned Halves = BEAT_W / DATA_W;  // bus transfers per 32 B beat

  typedef struct packed {
    logic [S_ID_W-1:0]  id;
    logic [DATA_W-1:0]  data;
    axi_resp_e          resp;
    logic               last;
    logic [LaneW-1:0]   user;
  } r_beat_t;

  // SLOT STATE
  logic [Slots-1:0] busy_q, busy_d;
  logic [Slots-1:0] head_q, head_d;
  logic [Slots-1:0] next_valid_q, next_valid_d;
  logic [Slots-1:0][RB_SLOT_W-1:0] next_q, next_d;
  logic [Slots-1:0][BEATS-1:0] avail_q, avail_d;
  logic [Ids-1:0] tail_valid_q, tail_valid_d;
  logic [Ids-1:0][RB_SLOT_W-1:0] tail_q, tail_d;

  // OP TABLE (written at allocation, read by the drain)
  logic [Slots-1:0][S_ID_W-1:0]      op_id_q;
  logic [Slots-1:0][5:0]             op_offset_q;
  logic [Slots-1:0][AXSIZE_W-1:0]    op_size_q;
  logic [Slots-1:0][6:0]             op_count_q;
  logic [Slots-1:0][5:0]             op_walk_q;
  logic [Slots-1:0]                  op_last_q;
  logic [Slots-1:0]                  op_single_q;  // one transfer left at the start
  logic [Slots-1:0][BEATS-1:0]       op_mask_q;

  // DRAIN
  logic [RB_SLOT_W:0]    used_q;
  logic cur_valid_q, cur_valid_d;
  logic [RB_SLOT_W-1:0] cur_slot_q, cur_slot_d;
  logic [5:0] cur_offset_q, cur_offset_d;
  logic [6:0] cur_remaining_q, cur_remaining_d;
  logic [AXSIZE_W-1:0] cur_size_q, cur_size_d;
  logic [5:0] cur_walk_q, cur_walk_d;
  logic [S_ID_W-1:0] cur_id_q, cur_id_d;
  logic cur_last_q, cur_last_d;
  logic                  pending_q;
  logic [S_ID_W-1:0]     pending_id_q;
  logic                  pending_last_q;
  logic                  pending_half_q;

  logic [Slots-1:0]      start_req;
  logic                  pick_valid;
  logic [RB_SLOT_W-1:0]  pick_slot;
  logic                  rsp_start;
  logic [RB_SLOT_W-1:0]  start_slot;
  logic                  sel_valid;
  logic [RB_SLOT_W-1:0]  sel_slot;
  logic [5:0]            sel_offset;
  logic [6:0]            sel_remaining;
  logic [AXSIZE_W-1:0]   sel_size;
  logic [5:0]            sel_walk;
  logic [S_ID_W-1:0]     sel_id;
  logic                  sel_last;
  logic                  sel_single;
  logic                  sel_beat;
  logic                  from_ram;
  logic                  from_rsp;
  logic                  out_space;
  logic                  go;
  logic                  complete;
  logic [5:0]            aligned_offset;
  logic [5:0]            next_offset;

  logic                  ram_re;
  logic [RamAddrW-1:0]   ram_raddr;
  logic [RamW-1:0]       ram_rdata;
  logic [RamW-1:0]       ram_wdata;

  logic                  out_push;
  r_beat_t               out_beat;
  logic                  out_ready;
  logic                  out_valid;
  r_beat_t               out_head;
  logic [OutCountW-1:0]  out_count;

  // FREE SLOT
  always_comb begin
    free_valid_o = 1'b0;
    free_slot_o  = '0;
    for (int index = Slots - 1; index >= 0; index--) begin
      if (!busy_q[index]) begin
        free_valid_o = 1'b1;
        free_slot_o  = RB_SLOT_W'(index);
      end
    end
  end

  // START CANDIDATES
  // A slot may start when it is the oldest of its ID and its first beat is buffered. The
  // arbiter sees registered state only. An op whose first beat is arriving starts straight
  // from the response when no buffered op is waiting, and otherwise joins the arbiter a cycle
  // later, which keeps the 48-slot arbiter off the path from the crossbar.
  always_comb begin
    for (int index = 0; index < Slots; index++) begin
      start_req[index] = busy_q[index] && head_q[index] && !cur_valid_q &&
                         avail_q[index][op_offset_q[index][5]];
    end
  end

  // A pick with room at the output is exactly a go without an op in progress. The pointer
  // moves on that form so that the response from the crossbar stays off the arbiter.
  slc_rr_arb #(
    .N(Slots)
  ) u_start_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (start_req),
    .advance_i   (pick_valid && out_space),
    // verilator lint_off PINCONNECTEMPTY
    .gnt_o       (),
    // verilator lint_on PINCONNECTEMPTY
    .gnt_idx_o   (pick_slot),
    .gnt_valid_o (pick_valid)
  );

  assign rsp_start = !cur_valid_q && !pick_valid && rd_rsp_valid_i &&
                     busy_q[rd_rsp_i.slot] && head_q[rd_rsp_i.slot] &&
                     (rd_rsp_i.beat == op_offset_q[rd_rsp_i.slot][5]);

  // TRANSFER SELECT
  // The op in progress is read from its own registers, to keep the op table muxes off the
  // path to go.
  assign start_slot    = pick_valid ? pick_slot : rd_rsp_i.slot;
  assign sel_valid     = cur_valid_q || pick_valid || rsp_start;
  assign sel_slot      = cur_valid_q ? cur_slot_q : start_slot;
  assign sel_offset    = cur_valid_q ? cur_offset_q : op_offset_q[start_slot];
  assign sel_remaining = cur_valid_q ? cur_remaining_q : op_count_q[start_slot];
  assign sel_size      = cur_valid_q ? cur_size_q : op_size_q[start_slot];
  assign sel_walk      = cur_valid_q ? cur_walk_q : op_walk_q[start_slot];
  assign sel_id        = cur_valid_q ? cur_id_q : op_id_q[start_slot];
  assign sel_last      = cur_valid_q ? cur_last_q : op_last_q[start_slot];
  assign sel_single    = cur_valid_q ? (cur_remaining_q == 7'd1) : op_single_q[start_slot];
  assign sel_beat      = sel_offset[5];

  // The buffer copy is preferred. The live beat is taken only when no RAM read is in flight,
  // because both would push into the output queue in the same cycle.
  always_comb begin
    if (cur_valid_q) begin
      from_ram = avail_q[cur_slot_q][cur_offset_q[5]];
      from_rsp = rd_rsp_valid_i && (rd_rsp_i.slot == cur_slot_q) &&
                 (rd_rsp_i.beat == cur_offset_q[5]) && !pending_q;
    end else begin
      from_ram = pick_valid;
      from_rsp = rsp_start && !pending_q;
    end
  end

  assign out_space = (out_count + OutCountW'(pending_q)) < OutCountW'(OutDepth);
  assign go        = sel_valid && out_space && (from_ram || from_rsp);
  assign complete  = go && sel_single;

  assign aligned_offset = sel_offset & (6'h3F << sel_size);
  assign next_offset    = (aligned_offset & ~sel_walk) |
                          ((aligned_offset + (6'd1 << sel_size)) & sel_walk);

  always_comb begin
    cur_valid_d     = cur_valid_q;
    cur_slot_d      = cur_slot_q;
    cur_offset_d    = cur_offset_q;
    cur_remaining_d = cur_remaining_q;
    cur_size_d      = cur_size_q;
    cur_walk_d      = cur_walk_q;
    cur_id_d        = cur_id_q;
    cur_last_d      = cur_last_q;
    if (go) begin
      cur_valid_d     = !complete;
      cur_slot_d      = sel_slot;
      cur_offset_d    = next_offset;
      cur_remaining_d = sel_remaining - 7'd1;
      cur_size_d      = sel_size;
      cur_walk_d      = sel_walk;
      cur_id_d        = sel_id;
      cur_last_d      = sel_last;
    end
  end

  // ORDER LISTS AND SLOT STATE
  logic link_tail;

  assign link_tail = tail_valid_q[alloc_id_i] && !(complete && (tail_q[alloc_id_i] == sel_slot));

  always_comb begin
    busy_d       = busy_q;
    head_d       = head_q;
    next_valid_d = next_valid_q;
    next_d       = next_q;
    avail_d      = avail_q;
    tail_valid_d = tail_valid_q;
    tail_d       = tail_q;

    if (rd_rsp_valid_i) avail_d[rd_rsp_i.slot][rd_rsp_i.beat] = 1'b1;

    if (complete) begin
      busy_d[sel_slot]       = 1'b0;
      head_d[sel_slot]       = 1'b0;
      next_valid_d[sel_slot] = 1'b0;
      avail_d[sel_slot]      = '0;
      if (next_valid_q[sel_slot]) begin
        head_d[next_q[sel_slot]] = 1'b1;
      end else begin
        tail_valid_d[sel_id] = 1'b0;
      end
    end

    if (alloc_i) begin
      busy_d[free_slot_o] = 1'b1;
      head_d[free_slot_o] = !link_tail;
      if (link_tail) begin
        next_valid_d[tail_q[alloc_id_i]] = 1'b1;
        next_d[tail_q[alloc_id_i]]       = free_slot_o;
      end
      tail_valid_d[alloc_id_i] = 1'b1;
      tail_d[alloc_id_i]       = free_slot_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= '0;
      head_q          <= '0;
      next_valid_q    <= '0;
      next_q          <= '0;
      avail_q         <= '0;
      tail_valid_q    <= '0;
      tail_q          <= '0;
      cur_valid_q     <= 1'b0;
      cur_slot_q      <= '0;
      cur_offset_q    <= '0;
      cur_remaining_q <= '0;
      pending_q       <= 1'b0;
      used_q          <= '0;
    end else begin
      busy_q          <= busy_d;
      head_q          <= head_d;
      next_valid_q    <= next_valid_d;
      next_q          <= next_d;
      avail_q         <= avail_d;
      tail_valid_q    <= tail_valid_d;
      tail_q          <= tail_d;
      cur_valid_q     <= cur_valid_d;
      cur_slot_q      <= cur_slot_d;
      cur_offset_q    <= cur_offset_d;
      cur_remaining_q <= cur_remaining_d;
      pending_q       <= go && from_ram;
      used_q          <= used_q + alloc_i - complete;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      op_id_q[free_slot_o]     <= alloc_id_i;
      op_offset_q[free_slot_o] <= alloc_offset_i;
      op_size_q[free_slot_o]   <= alloc_size_i;
      op_count_q[free_slot_o]  <= alloc_count_i;
      op_walk_q[free_slot_o]   <= alloc_walk_i;
      op_last_q[free_slot_o]   <= alloc_last_i;
      op_mask_q[free_slot_o]   <= alloc_mask_i;
      op_single_q[free_slot_o] <= (alloc_count_i == 7'd1);
    end
    cur_size_q <= cur_size_d;
    cur_walk_q <= cur_walk_d;
    cur_id_q   <= cur_id_d;
    cur_last_q <= cur_last_d;
    if (go && from_ram) begin
      pending_id_q   <= sel_id;
      pending_last_q <= complete && sel_last;
      pending_half_q <= sel_offset[4];
    end
  end

  // RETURN BUFFER
  assign ram_wdata = {rd_rsp_i.resp, rd_rsp_i.poison, rd_rsp_i.data};
  assign ram_re    = go && from_ram;
  assign ram_raddr = {sel_slot, sel_beat};

  slc_ram_1r1w #(
    .WIDTH (RamW),
    .DEPTH (RamDepth)
  ) u_buffer (
    .clk_i   (clk_i),
    .we_i    (rd_rsp_valid_i),
    .waddr_i ({rd_rsp_i.slot, rd_rsp_i.beat}),
    .wdata_i (ram_wdata),
    .re_i    (ram_re),
    .raddr_i (ram_raddr),
    .rdata_o (ram_rdata)
  );

  // R BEAT ASSEMBLY
  // A transfer carries the code of the 32 B beat it is cut from
  function automatic r_beat_t cut_beat(logic [RamW-1:0] word, logic half, logic [S_ID_W-1:0] id,
                                       logic last);
    r_beat_t                     beat;
    logic [BEAT_W-1:0]           data;
    logic [WORDS_PER_BEAT-1:0]   poison;
    axi_resp_e                   resp;
    data   = word[BEAT_W-1:0];
    poison = word[BEAT_W+:WORDS_PER_BEAT];
    resp   = axi_resp_e'(word[RamW-1-:2]);
    beat.id   = id;
    beat.last = last;
    if (Halves > 1) begin
      beat.data = DATA_W'(data >> (half ? DATA_W : 0));
      beat.user = LaneW'(poison >> (half ? LaneW : 0));
    end else begin
      beat.data = DATA_W'(data);
      beat.user = LaneW'(poison);
    end
    beat.resp = resp;
    return beat;
  endfunction

  always_comb begin
    if (pending_q) begin
      out_push = 1'b1;
      out_beat = cut_beat(ram_rdata, pending_half_q, pending_id_q, pending_last_q);
    end else begin
      out_push = go && from_rsp;
      out_beat = cut_beat(ram_wdata, sel_offset[4], sel_id, complete && sel_last);
    end
  end

  slc_fifo #(
    .T     (r_beat_t),
    .DEPTH (OutDepth)
  ) u_out (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (out_push),
    .push_ready_o (out_ready),
    .push_data_i  (out_beat),
    .pop_valid_o  (out_valid),
    .pop_ready_i  (rready_i),
    .pop_data_o   (out_head),
    .count_o      (out_count)
  );

  assign rvalid_o = out_valid;
  assign rid_o    = out_head.id;
  assign rdata_o  = out_head.data;
  assign rresp_o  = out_head.resp;
  assign rlast_o  = out_head.last;
  assign ruser_o  = out_head.user;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(rsp_port_a, rd_rsp_valid_i |-> rd_rsp_i.port == PORT_W'(PORT_INDEX))
  `SLC_ASSERT(rsp_beat_in_mask_a, rd_rsp_valid_i |-> op_mask_q[rd_rsp_i.slot][rd_rsp_i.beat])
  `SLC_ASSERT(rsp_last_a,
              rd_rsp_valid_i |-> rd_rsp_i.last == ((avail_q[rd_rsp_i.slot] |
                                                    (BEATS'(1) << rd_rsp_i.beat)) ==
                                                   op_mask_q[rd_rsp_i.slot]))
  `SLC_ASSERT(rsp_to_busy_slot_a, rd_rsp_valid_i |-> busy_q[rd_rsp_i.slot])
  `SLC_ASSERT(rsp_beat_once_a, rd_rsp_valid_i |-> !avail_q[rd_rsp_i.slot][rd_rsp_i.beat])
  `SLC_ASSERT(alloc_free_slot_a, alloc_i |-> free_valid_o)
  `SLC_ASSERT(out_no_overflow_a, out_push |-> out_ready)
  `SLC_ASSERT(slot_count_a, used_q == $countones(busy_q))
  `SLC_ASSERT(slot_limit_a, used_q <= (RB_SLOT_W + 1)'(Slots))
  `SLC_ASSERT(drain_head_a, cur_valid_q |-> busy_q[cur_slot_q] && head_q[cur_slot_q])
  `SLC_ASSERT(pick_advance_a, (pick_valid && out_space) == (go && pick_valid))
  `SLC_ASSERT(single_count_a, !cur_valid_q && sel_valid |-> sel_single == (sel_remaining == 7'd1))
  `SLC_ASSERT(one_head_per_id_a, alloc_i && !link_tail |-> !tail_valid_q[alloc_id_i] || complete)
  // verilog_format: on

endmodule
