// Write burst table, write slot pool and the B channel.
module slc_port_bresp
  import slc_pkg::*;
#(
  parameter int unsigned BURSTS     = 16,
  parameter int unsigned PORT_INDEX = 0,
  localparam int unsigned BurstW = $clog2(BURSTS)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // BURSTS
  output logic                  burst_ready_o,
  output logic [BurstW-1:0]     burst_index_o,
  input  logic                  burst_alloc_i,
  input  logic [S_ID_W-1:0]     burst_id_i,
  input  logic                  burst_excl_i,
  input  logic                  op_emit_i,
  input  logic [BurstW-1:0]     op_burst_i,
  input  logic                  op_last_i,      // last line op of its burst

  // WRITE SLOTS
  output logic                  slot_valid_o,
  output logic [WR_SLOT_W-1:0]  slot_o,
  input  logic                  slot_alloc_i,
  input  logic [BurstW-1:0]     slot_burst_i,
  input  logic                  wr_ack_valid_i,
  input  wr_ack_t               wr_ack_i,

  // B CHANNEL
  output logic                  bvalid_o,
  input  logic                  bready_i,
  output logic [S_ID_W-1:0]     bid_o,
  output logic [1:0]            bresp_o
);

  `include "slc_assert.svh"

  localparam int unsigned OpsW = 7;  // a burst inside 4 KB has at most 64 line ops

  // Code rank for merging: EXOKAY below OKAY, so one plain OKAY fails an exclusive burst
  function automatic logic [1:0] rank(axi_resp_e resp);
    case (resp)
      RESP_EXOKAY: return 2'd0;
      RESP_OKAY:   return 2'd1;
      RESP_SLVERR: return 2'd2;
      default:     return 2'd3;
    endcase
  endfunction

  function automatic axi_resp_e worst(axi_resp_e left, axi_resp_e right);
    return (rank(right) > rank(left)) ? right : left;
  endfunction

  // BURST TABLE
  logic [BURSTS-1:0] valid_q, valid_d;
  logic [BURSTS-1:0] done_q, done_d;
  logic [BURSTS-1:0][OpsW-1:0] open_q, open_d;  // line ops emitted and not acked
  axi_resp_e [BURSTS-1:0] resp_q, resp_d;
  logic [BURSTS-1:0][S_ID_W-1:0] id_q;
  logic [BurstW-1:0] head_q, head_d;
  logic [BurstW-1:0] tail_q, tail_d;

  // WRITE SLOTS
  logic [WR_SLOTS-1:0] slot_busy_q, slot_busy_d;
  logic [WR_SLOTS-1:0][BurstW-1:0] slot_burst_q;
  logic [$clog2(WR_SLOTS + 1)-1:0] slots_used_q;
  logic [BurstW-1:0]               ack_burst;
  logic                            b_fire;

  // Emitted ops are counted one cycle late to keep the split off the table.
  // Their acks come back through the crossbar several cycles later.
  logic                            emit_q;
  logic [BurstW-1:0]               emit_burst_q;
  logic                            emit_last_q;

  assign burst_ready_o = !valid_q[tail_q];
  assign burst_index_o = tail_q;
  assign ack_burst     = slot_burst_q[wr_ack_i.slot];

  assign bvalid_o = valid_q[head_q] && done_q[head_q] && (open_q[head_q] == '0);
  assign bid_o    = id_q[head_q];
  assign bresp_o  = resp_q[head_q];
  assign b_fire   = bvalid_o && bready_i;

  always_comb begin
    valid_d = valid_q;
    done_d  = done_q;
    open_d  = open_q;
    resp_d  = resp_q;
    head_d  = head_q;
    tail_d  = tail_q;

    // The first op of a burst is emitted in its allocation cycle
    if (burst_alloc_i) begin
      valid_d[tail_q] = 1'b1;
      done_d[tail_q]  = 1'b0;
      open_d[tail_q]  = '0;
      resp_d[tail_q]  = burst_excl_i ? RESP_EXOKAY : RESP_OKAY;
      tail_d          = tail_q + 1'b1;
    end

    for (int index = 0; index < BURSTS; index++) begin
      if (emit_q && (emit_burst_q == BurstW'(index))) begin
        open_d[index] = open_d[index] + 1'b1;
        if (emit_last_q) done_d[index] = 1'b1;
      end
      if (wr_ack_valid_i && (ack_burst == BurstW'(index))) begin
        open_d[index] = open_d[index] - 1'b1;
        resp_d[index] = worst(resp_d[index], wr_ack_i.resp);
      end
    end

    if (b_fire) begin
      valid_d[head_q] = 1'b0;
      head_d          = head_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      done_q  <= '0;
      open_q  <= '0;
      resp_q  <= {BURSTS{RESP_OKAY}};
      head_q  <= '0;
      tail_q  <= '0;
      emit_q  <= 1'b0;
    end else begin
      emit_q  <= op_emit_i;
      valid_q <= valid_d;
      done_q  <= done_d;
      open_q  <= open_d;
      resp_q  <= resp_d;
      head_q  <= head_d;
      tail_q  <= tail_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_alloc_i) id_q[tail_q] <= burst_id_i;
    if (op_emit_i) begin
      emit_burst_q <= op_burst_i;
      emit_last_q  <= op_last_i;
    end
  end

  // SLOT POOL
  always_comb begin
    slot_valid_o = 1'b0;
    slot_o       = '0;
    for (int index = WR_SLOTS - 1; index >= 0; index--) begin
      if (!slot_busy_q[index]) begin
        slot_valid_o = 1'b1;
        slot_o       = WR_SLOT_W'(index);
      end
    end
  end

  always_comb begin
    slot_busy_d = slot_busy_q;
    if (wr_ack_valid_i) slot_busy_d[wr_ack_i.slot] = 1'b0;
    if (slot_alloc_i) slot_busy_d[slot_o] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q  <= '0;
      slots_used_q <= '0;
    end else begin
      slot_busy_q  <= slot_busy_d;
      slots_used_q <= slots_used_q + slot_alloc_i - wr_ack_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_alloc_i) slot_burst_q[slot_o] <= slot_burst_i;
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(burst_alloc_free_a, burst_alloc_i |-> burst_ready_o)
  `SLC_ASSERT(op_to_open_burst_a,
              op_emit_i |-> (valid_q[op_burst_i] && !done_q[op_burst_i]) ||
                            (burst_alloc_i && (op_burst_i == tail_q)))
  `SLC_ASSERT(late_emit_open_burst_a, emit_q |-> valid_q[emit_burst_q] && !done_q[emit_burst_q])
  `SLC_ASSERT(slot_alloc_free_a, slot_alloc_i |-> slot_valid_o)
  `SLC_ASSERT(ack_port_a, wr_ack_valid_i |-> wr_ack_i.port == PORT_W'(PORT_INDEX))
  `SLC_ASSERT(ack_busy_slot_a, wr_ack_valid_i |-> slot_busy_q[wr_ack_i.slot])
  `SLC_ASSERT(ack_open_burst_a, wr_ack_valid_i |-> valid_q[ack_burst] && (open_q[ack_burst] != '0))
  `SLC_ASSERT(slot_counter_a, slots_used_q == $countones(slot_busy_q))
  `SLC_ASSERT(b_stable_a, bvalid_o && !bready_i |=> bvalid_o && $stable(bid_o) && $stable(bresp_o))
  // verilog_format: on

endmodule
