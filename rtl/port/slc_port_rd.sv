// Read address path: burst split, slot reservation and line op issue.
module slc_port_rd
  import slc_pkg::*;
  import slc_port_pkg::*;
#(
  parameter int unsigned DATA_W     = 256,
  parameter int unsigned PORT_INDEX = 0,
  parameter int unsigned SLICE_BITS = 3,
  localparam int unsigned LaneW = DATA_W / 64
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  enable_i,

  // AR CHANNEL
  input  logic                  arvalid_i,
  output logic                  arready_o,
  input  logic [S_ID_W-1:0]     arid_i,
  input  logic [PA_W-1:0]       araddr_i,
  input  logic [AXLEN_W-1:0]    arlen_i,
  input  logic [AXSIZE_W-1:0]   arsize_i,
  input  logic [1:0]            arburst_i,
  input  logic                  arlock_i,
  input  logic [AXUSER_W-1:0]   aruser_i,

  // R CHANNEL
  output logic                  rvalid_o,
  input  logic                  rready_i,
  output logic [S_ID_W-1:0]     rid_o,
  output logic [DATA_W-1:0]     rdata_o,
  output logic [1:0]            rresp_o,
  output logic                  rlast_o,
  output logic [LaneW-1:0]      ruser_o,

  // CROSSBAR
  output logic                  rd_req_valid_o,
  input  logic                  rd_req_ready_i,
  output rd_req_t               rd_req_o,
  output logic [SLICE_W-1:0]    rd_req_slice_o,
  input  logic                  rd_rsp_valid_i,
  input  rd_rsp_t               rd_rsp_i
);

  `include "slc_assert.svh"

  typedef struct packed {
    rd_req_t             req;
    logic [SLICE_W-1:0]  slice;
  } issue_t;

  // BURST CURSOR
  logic cur_valid_q, cur_valid_d;
  logic [PA_W-1:0] cur_addr_q, cur_addr_d;
  logic [AXLEN_W:0] cur_remaining_q, cur_remaining_d;
  logic [AXSIZE_W-1:0] cur_size_q, cur_size_d;
  axi_burst_e cur_burst_q, cur_burst_d;
  logic [11:0] cur_wrap_q, cur_wrap_d;
  logic [S_ID_W-1:0] cur_id_q, cur_id_d;
  logic [PART_W-1:0] cur_part_q, cur_part_d;
  hint_e cur_hint_q, cur_hint_d;
  logic cur_excl_q, cur_excl_d;

  logic                  ar_fire;
  logic                  emit;
  logic                  space;
  logic [PA_W-1:0]       split_addr;
  logic [AXLEN_W:0]      split_remaining;
  logic [AXSIZE_W-1:0]   split_size;
  axi_burst_e            split_burst;
  logic [11:0]           split_wrap;
  logic [S_ID_W-1:0]     split_id;
  logic [PART_W-1:0]     split_part;
  hint_e                 split_hint;
  logic                  split_excl;

  line_addr_t            op_line;
  logic [BEATS-1:0]      op_beat_mask;
  logic                  op_crit_beat;
  logic [6:0]            op_count;
  logic                  op_last;
  logic [5:0]            op_walk;
  logic [PA_W-1:0]       next_addr;
  logic [AXLEN_W:0]      next_remaining;

  logic                  slot_valid;
  logic [RB_SLOT_W-1:0]  slot;
  logic                  issue_ready;
  logic                  issue_valid;
  issue_t                issue;
  issue_t                issue_head;

  assign space     = issue_ready && slot_valid;
  assign arready_o = enable_i && !cur_valid_q && space;
  assign ar_fire   = arvalid_i && arready_o;
  assign emit      = cur_valid_q ? space : ar_fire;

  // The first op of a burst is cut straight from the AR channel, so it leaves one cycle
  // after the handshake.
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
    end else begin
      split_addr      = araddr_i;
      split_remaining = {1'b0, arlen_i} + 1'b1;
      split_size      = arsize_i;
      split_burst     = axi_burst_e'(arburst_i);
      split_wrap      = slc_port_wrap_mask(arlen_i, arsize_i);
      split_id        = arid_i;
      split_part      = aruser_i[PART_W-1:0];
      split_hint      = slc_port_hint(aruser_i[5:4]);
      split_excl      = slc_port_excl_ok(arlock_i, araddr_i[11:0], arlen_i, arsize_i, arburst_i);
    end
  end

  slc_port_split #(
    .SPLIT_WRAP(1'b0)
  ) u_split (
    .addr_i           (split_addr),
    .remaining_i      (split_remaining),
    .size_i           (split_size),
    .burst_i          (split_burst),
    .wrap_mask_i      (split_wrap),
    .line_o           (op_line),
    .beat_mask_o      (op_beat_mask),
    .crit_beat_o      (op_crit_beat),
    .count_o          (op_count),
    .last_o           (op_last),
    .walk_mask_o      (op_walk),
    .next_addr_o      (next_addr),
    .next_remaining_o (next_remaining)
  );

  always_comb begin
    cur_valid_d     = cur_valid_q;
    cur_addr_d      = cur_addr_q;
    cur_remaining_d = cur_remaining_q;
    cur_size_d      = cur_size_q;
    cur_burst_d     = cur_burst_q;
    cur_wrap_d      = cur_wrap_q;
    cur_id_d        = cur_id_q;
    cur_part_d      = cur_part_q;
    cur_hint_d      = cur_hint_q;
    cur_excl_d      = cur_excl_q;
    if (emit) begin
      cur_valid_d     = !op_last;
      cur_addr_d      = next_addr;
      cur_remaining_d = next_remaining;
      cur_size_d      = split_size;
      cur_burst_d     = split_burst;
      cur_wrap_d      = split_wrap;
      cur_id_d        = split_id;
      cur_part_d      = split_part;
      cur_hint_d      = split_hint;
      cur_excl_d      = split_excl;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else begin
      cur_valid_q <= cur_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    cur_addr_q      <= cur_addr_d;
    cur_remaining_q <= cur_remaining_d;
    cur_size_q      <= cur_size_d;
    cur_burst_q     <= cur_burst_d;
    cur_wrap_q      <= cur_wrap_d;
    cur_id_q        <= cur_id_d;
    cur_part_q      <= cur_part_d;
    cur_hint_q      <= cur_hint_d;
    cur_excl_q      <= cur_excl_d;
  end

  // ISSUE QUEUE
  always_comb begin
    issue.req.line      = op_line;
    issue.req.beat_mask = op_beat_mask;
    issue.req.crit_beat = op_crit_beat;
    issue.req.part      = split_part;
    issue.req.hint      = split_hint;
    issue.req.excl      = split_excl;
    issue.req.port      = PORT_W'(PORT_INDEX);
    issue.req.id        = split_id;
    issue.req.slot      = slot;
    issue.slice         = slice_hash(op_line, SLICE_BITS);
  end

  // The head of the queue is its output register, which a push into an empty queue loads
  // directly, so the op still leaves one cycle after AR and rd_req_o comes from flops.
  slc_port_reg_slice #(
    .T(issue_t)
  ) u_issue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (emit),
    .in_ready_o  (issue_ready),
    .in_data_i   (issue),
    .out_valid_o (issue_valid),
    .out_ready_i (rd_req_ready_i),
    .out_data_o  (issue_head)
  );

  assign rd_req_valid_o = issue_valid;
  assign rd_req_o       = issue_head.req;
  assign rd_req_slice_o = issue_head.slice;

  // RETURN BUFFER
  slc_port_rob #(
    .DATA_W     (DATA_W),
    .PORT_INDEX (PORT_INDEX)
  ) u_rob (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .free_valid_o   (slot_valid),
    .free_slot_o    (slot),
    .alloc_i        (emit),
    .alloc_id_i     (split_id),
    .alloc_offset_i (split_addr[5:0]),
    .alloc_size_i   (split_size),
    .alloc_count_i  (op_count),
    .alloc_walk_i   (op_walk),
    .alloc_last_i   (op_last),
    .alloc_mask_i   (op_beat_mask),
    .rd_rsp_valid_i (rd_rsp_valid_i),
    .rd_rsp_i       (rd_rsp_i),
    .rvalid_o       (rvalid_o),
    .rready_i       (rready_i),
    .rid_o          (rid_o),
    .rdata_o        (rdata_o),
    .rresp_o        (rresp_o),
    .rlast_o        (rlast_o),
    .ruser_o        (ruser_o)
  );

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(issue_no_overflow_a, emit |-> issue_ready && slot_valid)
  `SLC_ASSERT(excl_single_op_a, emit && split_excl |-> op_last)
  `SLC_ASSERT(crit_in_mask_a, emit |-> op_beat_mask[op_crit_beat])
  // verilog_format: on

endmodule
