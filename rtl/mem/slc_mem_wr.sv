// Write-back path of a memory port: AW arbitration among the slices, W in AW order, B routing.
module slc_mem_wr
  import slc_pkg::*;
#(
  parameter int unsigned DATA_W     = 256,
  parameter int unsigned NUM_SLICES = 4,
  localparam int unsigned Lanes = DATA_W / 64
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                active_i,

  // SLICES
  input  logic     [NUM_SLICES-1:0]           wb_valid_i,
  output logic     [NUM_SLICES-1:0]           wb_ready_o,
  input  wb_beat_t [NUM_SLICES-1:0]           wb_i,
  output logic     [NUM_SLICES-1:0]           wb_ack_valid_o,
  output wb_ack_t  [NUM_SLICES-1:0]           wb_ack_o,

  // AXI WRITE
  output logic                                awvalid_o,
  input  logic                                awready_i,
  output logic     [M_ID_W-1:0]               awid_o,
  output logic     [PA_W-1:0]                 awaddr_o,
  output logic     [AXLEN_W-1:0]              awlen_o,
  output logic     [AXSIZE_W-1:0]             awsize_o,
  output logic     [1:0]                      awburst_o,
  output logic                                wvalid_o,
  input  logic                                wready_i,
  output logic     [DATA_W-1:0]               wdata_o,
  output logic     [DATA_W/8-1:0]             wstrb_o,
  output logic                                wlast_o,
  output logic     [Lanes-1:0]                wuser_o,
  input  logic                                bvalid_i,
  output logic                                bready_o,
  input  logic     [M_ID_W-1:0]               bid_i,
  input  logic     [1:0]                      bresp_i
);

  `include "slc_assert.svh"

  localparam int unsigned SliceSelW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned MemBeats = LINE_BYTES * 8 / DATA_W;
  localparam int unsigned Halves = BEAT_W / DATA_W;
  localparam int unsigned IdW = SliceSelW + WB_W;  // {slice, write-back entry}
  localparam int unsigned SizeCode = $clog2(DATA_W / 8);
  localparam int unsigned BeatDepth = 2 * BEATS;  // two lines per slice
  localparam int unsigned OrderDepth = 4;

  typedef struct packed {
    logic                        last;
    logic [BEAT_W-1:0]           data;
    logic [BEAT_STRB_W-1:0]      strb;
    logic [WORDS_PER_BEAT-1:0]   poison;
  } wb_data_t;

  typedef struct packed {
    line_addr_t                  line;
    logic [WB_W-1:0]             wb;
  } wb_line_t;

  // SLICE QUEUES
  // A line enters AW arbitration only once its last beat is queued, so W never waits for a slice.
  logic     [NUM_SLICES-1:0] line_valid;
  wb_line_t [NUM_SLICES-1:0] line_head;
  logic     [NUM_SLICES-1:0] data_valid;
  wb_data_t [NUM_SLICES-1:0] data_head;
  logic     [NUM_SLICES-1:0] data_pop;
  logic     [NUM_SLICES-1:0] aw_grant;
  logic     [SliceSelW-1:0]  aw_grant_index;
  logic                      aw_granted;
  logic                      aw_load;
  logic                      aw_valid_q;

  // The ready of each slice is a flop loaded from the queue counts of the next cycle, so that
  // it drives its port directly. It is low in the first cycle after reset, like active_i.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_queue
    localparam int unsigned DataCountW = $clog2(BeatDepth + 1);

    logic                  line_ready;
    logic                  data_ready;
    logic [DataCountW-1:0] data_count;
    logic [1:0]            line_count;
    logic                  line_pop;
    logic                  ready_q;
    logic                  ready_port_q;  // copy that drives only the port
    logic                  ready_d;
    logic     take;
    wb_data_t data_in;
    wb_line_t line_in;

    assign take     = wb_valid_i[slice] && ready_q;
    assign line_pop = aw_grant[slice] && aw_load;

    assign ready_d = (line_count + 2'(take && wb_i[slice].last) - 2'(line_pop) != 2'd2) &&
                     (data_count + DataCountW'(take) - DataCountW'(data_pop[slice]) !=
                      DataCountW'(BeatDepth));

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q <= 1'b0;
      end else begin
        ready_q <= ready_d;
      end
    end

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_port_q <= 1'b0;
      end else begin
        ready_port_q <= ready_d;
      end
    end

    assign wb_ready_o[slice] = ready_port_q;

    assign data_in = '{
      last:   wb_i[slice].last,
      data:   wb_i[slice].data,
      strb:   wb_i[slice].strb,
      poison: wb_i[slice].poison
    };
    assign line_in = '{line: wb_i[slice].line, wb: wb_i[slice].wb};

    slc_fifo #(
      .T     (wb_data_t),
      .DEPTH (BeatDepth)
    ) u_data (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (take),
      .push_ready_o (data_ready),
      .push_data_i  (data_in),
      .pop_valid_o  (data_valid[slice]),
      .pop_ready_i  (data_pop[slice]),
      .pop_data_o   (data_head[slice]),
      .count_o      (data_count)
    );

    slc_fifo #(
      .T     (wb_line_t),
      .DEPTH (2)
    ) u_line (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (take && wb_i[slice].last),
      .push_ready_o (line_ready),
      .push_data_i  (line_in),
      .pop_valid_o  (line_valid[slice]),
      .pop_ready_i  (line_pop),
      .pop_data_o   (line_head[slice]),
      .count_o      (line_count)
    );

    // Lines waiting for AW still have every beat queued
    // verilog_format: off
    `SLC_ASSERT(line_beats_queued_a, 32'(line_count) * BEATS <= 32'(data_count))
    `SLC_ASSERT(ready_matches_queues_a, ready_q |-> line_ready && data_ready && active_i)
    `SLC_ASSERT(ready_copy_a, wb_ready_o[slice] == ready_q)
    // verilog_format: on
  end

  // AW ARBITRATION
  logic                 aw_room;
  logic                 order_ready;
  logic                 order_valid;
  logic [SliceSelW-1:0] order_slice;
  logic                 order_pop;
  logic [$clog2(OrderDepth+1)-1:0] order_count_unused;

  slc_rr_arb #(
    .N(NUM_SLICES)
  ) u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (line_valid),
    .advance_i   (aw_load),
    .gnt_o       (aw_grant),
    .gnt_idx_o   (aw_grant_index),
    .gnt_valid_o (aw_granted)
  );

  assign aw_room = !aw_valid_q || awready_i;
  assign aw_load = aw_granted && aw_room && order_ready;

  // AW REGISTER
  logic           aw_port_valid_q;  // copy that drives only the port
  logic [IdW-1:0] aw_id_q;
  line_addr_t     aw_line_q;
  wb_line_t       chosen;

  assign chosen = line_head[aw_grant_index];

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (aw_room) begin
      aw_valid_q <= aw_load;
    end
  end

  // Both flops of each pair are kept, or synthesis would merge the port copies back into
  // the flops with internal loads.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_port_valid_q <= 1'b0;
    end else if (aw_room) begin
      aw_port_valid_q <= aw_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_id_q   <= {aw_grant_index, chosen.wb};
      aw_line_q <= chosen.line;
    end
  end

  assign awvalid_o = aw_port_valid_q;
  assign awid_o    = M_ID_W'(aw_id_q);
  assign awaddr_o  = {aw_line_q, 6'd0};
  assign awlen_o   = AXLEN_W'(MemBeats - 1);
  assign awsize_o  = AXSIZE_W'(SizeCode);
  assign awburst_o = BURST_INCR;

  // W ORDER
  // The order queue is written with the AW register, so W of a line trails its AW by a cycle.
  slc_fifo #(
    .T     (logic [SliceSelW-1:0]),
    .DEPTH (OrderDepth)
  ) u_order (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (aw_load),
    .push_ready_o (order_ready),
    .push_data_i  (aw_grant_index),
    .pop_valid_o  (order_valid),
    .pop_ready_i  (order_pop),
    .pop_data_o   (order_slice),
    .count_o      (order_count_unused)
  );

  // W REGISTER
  logic                 w_room;
  logic                 w_load;
  logic                 half_q;
  logic                 slice_beat_done;
  wb_data_t             current;
  logic                 w_valid_q;
  logic                 w_port_valid_q;  // copy that drives only the port
  logic [DATA_W-1:0]    w_data_q;
  logic [DATA_W/8-1:0]  w_strb_q;
  logic                 w_last_q;
  logic [Lanes-1:0]     w_user_q;

  assign current = data_head[order_slice];
  assign w_room  = !w_valid_q || wready_i;
  assign w_load  = order_valid && data_valid[order_slice] && w_room;

  if (Halves == 1) begin : g_full_width
    assign half_q          = 1'b0;
    assign slice_beat_done = 1'b1;
  end else begin : g_half_width
    logic half_r;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        half_r <= 1'b0;
      end else if (w_load) begin
        half_r <= !half_r;
      end
    end

    assign half_q          = half_r;
    assign slice_beat_done = half_r;
  end

  always_comb begin
    data_pop = '0;
    data_pop[order_slice] = w_load && slice_beat_done;
  end

  assign order_pop = w_load && slice_beat_done && current.last;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (w_room) begin
      w_valid_q <= w_load;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_port_valid_q <= 1'b0;
    end else if (w_room) begin
      w_port_valid_q <= w_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data_q <= current.data[half_q*DATA_W+:DATA_W];
      w_strb_q <= current.strb[half_q*(DATA_W/8)+:(DATA_W/8)];
      w_user_q <= current.poison[half_q*Lanes+:Lanes];
      w_last_q <= current.last && slice_beat_done;
    end
  end

  assign wvalid_o = w_port_valid_q;
  assign wdata_o  = w_data_q;
  assign wstrb_o  = w_strb_q;
  assign wlast_o  = w_last_q;
  assign wuser_o  = w_user_q;

  // B ROUTING
  logic                  b_valid_q;
  logic [IdW-1:0]        b_id_q;
  axi_resp_e             b_resp_q;
  logic [SliceSelW-1:0]  b_slice;
  logic [NUM_SLICES-1:0] ack_valid_q;
  wb_ack_t [NUM_SLICES-1:0] ack_q;  // one copy per slice port
  logic                  bready_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign bready_o = bready_q;
  assign b_slice  = b_id_q[IdW-1:WB_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q   <= 1'b0;
      ack_valid_q <= '0;
    end else begin
      b_valid_q <= bvalid_i && active_i;
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        ack_valid_q[slice] <= b_valid_q && (b_slice == SliceSelW'(slice));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bvalid_i) begin
      b_id_q   <= IdW'(bid_i);
      b_resp_q <= axi_resp_e'(bresp_i);
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_ack
    always_ff @(posedge clk_i) begin
      if (b_valid_q && b_slice == SliceSelW'(slice)) begin
        ack_q[slice] <= '{wb: b_id_q[WB_W-1:0], resp: b_resp_q};
      end
    end

    assign wb_ack_valid_o[slice] = ack_valid_q[slice];
    assign wb_ack_o[slice]       = ack_q[slice];
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(aw_hold_a,
              awvalid_o && !awready_i |=> awvalid_o && $stable(awid_o) && $stable(awaddr_o))
  `SLC_ASSERT(w_hold_a,
              wvalid_o && !wready_i |=> wvalid_o && $stable(wdata_o) && $stable(wstrb_o) &&
                                        $stable(wlast_o) && $stable(wuser_o))
  `SLC_ASSERT(b_always_taken_a, active_i |-> bready_o)
  `SLC_ASSERT(aw_copy_a, awvalid_o == aw_valid_q)
  `SLC_ASSERT(w_copy_a, wvalid_o == w_valid_q)
  `SLC_ASSERT(b_slice_range_a, b_valid_q |-> int'(b_slice) < NUM_SLICES)
  // verilog_format: on

  if (IdW < M_ID_W) begin : g_id_check
    // verilog_format: off
    `SLC_ASSERT(b_id_width_a, bvalid_i && active_i |-> bid_i[M_ID_W-1:IdW] == '0)
    // verilog_format: on
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_check
    logic second_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        second_q <= 1'b0;
      end else if (wb_valid_i[slice] && wb_ready_o[slice]) begin
        second_q <= !wb_i[slice].last;
      end
    end

    // verilog_format: off
    `SLC_ASSERT(wb_hold_a,
                wb_valid_i[slice] && !wb_ready_o[slice]
                |=> wb_valid_i[slice] && $stable(wb_i[slice]))
    `SLC_ASSERT(wb_beat_order_a,
                wb_valid_i[slice] |-> wb_i[slice].beat == second_q &&
                                      wb_i[slice].last == second_q)
    // verilog_format: on
  end

endmodule
