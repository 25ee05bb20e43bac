// Fill path of a memory port: AR arbitration among the slices and R routing back to the MSHRs.
module slc_mem_rd
  import slc_pkg::*;
#(
  parameter int unsigned DATA_W     = 256,
  parameter int unsigned NUM_SLICES = 4,
  localparam int unsigned Lanes = DATA_W / 64
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  active_i,

  // SLICES
  input  logic       [NUM_SLICES-1:0]           fill_req_valid_i,
  output logic       [NUM_SLICES-1:0]           fill_req_ready_o,
  input  fill_req_t  [NUM_SLICES-1:0]           fill_req_i,
  output logic       [NUM_SLICES-1:0]           fill_valid_o,
  output fill_beat_t [NUM_SLICES-1:0]           fill_o,

  // AXI READ
  output logic                                  arvalid_o,
  input  logic                                  arready_i,
  output logic       [M_ID_W-1:0]               arid_o,
  output logic       [PA_W-1:0]                 araddr_o,
  output logic       [AXLEN_W-1:0]              arlen_o,
  output logic       [AXSIZE_W-1:0]             arsize_o,
  output logic       [1:0]                      arburst_o,
  input  logic                                  rvalid_i,
  output logic                                  rready_o,
  input  logic       [M_ID_W-1:0]               rid_i,
  input  logic       [DATA_W-1:0]               rdata_i,
  input  logic       [1:0]                      rresp_i,
  input  logic                                  rlast_i,
  input  logic       [Lanes-1:0]                ruser_i
);

  `include "slc_assert.svh"

  localparam int unsigned SliceSelW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned MemBeats = LINE_BYTES * 8 / DATA_W;  // memory beats per line
  localparam int unsigned CountW = $clog2(MemBeats);
  localparam int unsigned Halves = BEAT_W / DATA_W;  // memory beats per slice beat
  localparam int unsigned EntryW = SliceSelW + MSHR_W;  // {slice, MSHR}
  localparam int unsigned Entries = 1 << EntryW;
  localparam int unsigned IdW = 1 + EntryW;  // {critical beat, slice, MSHR}
  localparam int unsigned SizeCode = $clog2(DATA_W / 8);

  // SLICE REQUEST QUEUES
  logic      [NUM_SLICES-1:0] head_valid;
  fill_req_t [NUM_SLICES-1:0] head;
  logic      [NUM_SLICES-1:0] grant;
  logic      [SliceSelW-1:0]  grant_index;
  logic                       granted;
  logic                       ar_room;
  logic                       ar_load;
  logic                       ar_valid_q;
  logic      [NUM_SLICES-1:0] push_ready;
  logic      [NUM_SLICES-1:0] ready_q;
  logic      [NUM_SLICES-1:0] ready_port_q;  // copies that drive only the ports

  // The ready of each slice is a flop loaded from the queue count of the next cycle, so that
  // it drives its port directly. It is low in the first cycle after reset, like active_i.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_queue
    logic [1:0] count;
    logic       push;
    logic       pop;

    assign push = fill_req_valid_i[slice] && ready_q[slice];
    assign pop  = grant[slice] && ar_load;

    slc_fifo #(
      .T     (fill_req_t),
      .DEPTH (2)
    ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push),
      .push_ready_o (push_ready[slice]),
      .push_data_i  (fill_req_i[slice]),
      .pop_valid_o  (head_valid[slice]),
      .pop_ready_i  (pop),
      .pop_data_o   (head[slice]),
      .count_o      (count)
    );

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q[slice] <= 1'b0;
      end else begin
        ready_q[slice] <= count + 2'(push) - 2'(pop) != 2'd2;
      end
    end

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_port_q[slice] <= 1'b0;
      end else begin
        ready_port_q[slice] <= count + 2'(push) - 2'(pop) != 2'd2;
      end
    end

    assign fill_req_ready_o[slice] = ready_port_q[slice];

    // verilog_format: off
    `SLC_ASSERT(ready_matches_queue_a, ready_q[slice] |-> push_ready[slice] && active_i)
    `SLC_ASSERT(ready_copy_a, fill_req_ready_o[slice] == ready_q[slice])
    // verilog_format: on
  end

  // AR ARBITRATION
  slc_rr_arb #(
    .N(NUM_SLICES)
  ) u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (head_valid),
    .advance_i   (ar_load),
    .gnt_o       (grant),
    .gnt_idx_o   (grant_index),
    .gnt_valid_o (granted)
  );

  assign ar_room = !ar_valid_q || arready_i;
  assign ar_load = granted && ar_room;

  // AR REGISTER
  // The critical beat rides in the top ID bit, so R beats can be placed without a lookup.
  logic              ar_port_valid_q;  // copy that drives only the port
  logic [IdW-1:0]    ar_id_q;
  logic [PA_W-1:0]   ar_addr_q;
  fill_req_t         chosen;

  assign chosen = head[grant_index];

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_room) begin
      ar_valid_q <= granted;
    end
  end

  // Both flops are kept, or synthesis would merge the port copy back into the flop with
  // internal loads.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_port_valid_q <= 1'b0;
    end else if (ar_room) begin
      ar_port_valid_q <= granted;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_id_q   <= {chosen.crit_beat, grant_index, chosen.mshr};
      ar_addr_q <= {chosen.line, chosen.crit_beat, 5'd0};
    end
  end

  assign arvalid_o = ar_port_valid_q;
  assign arid_o    = M_ID_W'(ar_id_q);
  assign araddr_o  = ar_addr_q;
  assign arlen_o   = AXLEN_W'(MemBeats - 1);
  assign arsize_o  = AXSIZE_W'(SizeCode);
  assign arburst_o = BURST_WRAP;

  // R INPUT REGISTER
  logic              r_valid_q;
  logic [IdW-1:0]    r_id_q;
  logic [DATA_W-1:0] r_data_q;
  axi_resp_e         r_resp_q;
  logic              r_last_q;
  logic [Lanes-1:0]  r_user_q;

  logic rready_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign rready_o = rready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= rvalid_i && active_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rvalid_i) begin
      r_id_q   <= IdW'(rid_i);
      r_data_q <= rdata_i;
      r_resp_q <= axi_resp_e'(rresp_i);
      r_last_q <= rlast_i;
      r_user_q <= ruser_i;
    end
  end

  // BEAT COUNT PER ID
  // Beats of different IDs may interleave, so each {slice, MSHR} keeps its own position.
  logic [EntryW-1:0]  r_entry;
  logic               r_crit;
  logic [SliceSelW-1:0] r_slice;
  logic [MSHR_W-1:0]  r_mshr;
  logic [CountW-1:0]  count_q [Entries];
  logic [CountW-1:0]  r_count;

  assign r_entry = r_id_q[EntryW-1:0];
  assign r_crit  = r_id_q[IdW-1];
  assign r_slice = r_id_q[EntryW-1:MSHR_W];
  assign r_mshr  = r_id_q[MSHR_W-1:0];
  assign r_count = count_q[r_entry];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        count_q[entry] <= '0;
      end
    end else if (r_valid_q) begin
      count_q[r_entry] <= r_last_q ? '0 : r_count + 1'b1;
    end
  end

  // FILL OUTPUT REGISTERS
  // Each slice has its own copy of the beat register, so no output flop drives more than one
  // port.
  logic [NUM_SLICES-1:0] fill_valid_q;
  fill_beat_t [NUM_SLICES-1:0] fill_q;
  logic                  beat_valid;
  logic [SliceSelW-1:0]  beat_slice;
  fill_beat_t            beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= '0;
    end else begin
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        fill_valid_q[slice] <= beat_valid && (beat_slice == SliceSelW'(slice));
      end
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_fill
    always_ff @(posedge clk_i) begin
      if (beat_valid && beat_slice == SliceSelW'(slice)) fill_q[slice] <= beat;
    end

    assign fill_valid_o[slice] = fill_valid_q[slice];
    assign fill_o[slice]       = fill_q[slice];
  end

  if (Halves == 1) begin : g_full_width
    // One memory beat per slice beat
    assign beat_valid = r_valid_q;
    assign beat_slice = r_slice;

    always_comb begin
      beat        = '0;
      beat.mshr   = r_mshr;
      beat.beat   = r_crit ^ r_count[0];
      beat.last   = r_last_q;
      beat.resp   = r_resp_q;
      beat.data   = BEAT_W'(r_data_q);
      beat.poison = WORDS_PER_BEAT'(r_user_q);
    end
  end else begin : g_half_width
    // HALF-BEAT ASSEMBLY
    // The lower half of each slice beat waits in a small RAM indexed by {slice, MSHR}.
    localparam int unsigned HalfW = DATA_W + Lanes + 2;

    logic [HalfW-1:0]      low_rdata;
    logic                  upper_q;
    logic [EntryW-1:0]     upper_id_q;
    logic [DATA_W-1:0]     upper_data_q;
    axi_resp_e             upper_resp_q;
    logic                  upper_last_q;
    logic [Lanes-1:0]      upper_user_q;
    logic                  upper_beat_q;
    logic [DATA_W-1:0]     low_data;
    logic [Lanes-1:0]      low_user;
    axi_resp_e             low_resp;
    logic                  upper_half;

    assign upper_half = r_count[0];

    slc_ram_1r1w #(
      .WIDTH (HalfW),
      .DEPTH (Entries)
    ) u_low_half (
      .clk_i   (clk_i),
      .we_i    (r_valid_q && !upper_half),
      .waddr_i (r_entry),
      .wdata_i ({r_resp_q, r_user_q, r_data_q}),
      .re_i    (r_valid_q && upper_half),
      .raddr_i (r_entry),
      .rdata_o (low_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        upper_q <= 1'b0;
      end else begin
        upper_q <= r_valid_q && upper_half;
      end
    end

    always_ff @(posedge clk_i) begin
      if (r_valid_q && upper_half) begin
        upper_id_q   <= r_entry;
        upper_data_q <= r_data_q;
        upper_resp_q <= r_resp_q;
        upper_last_q <= r_last_q;
        upper_user_q <= r_user_q;
        upper_beat_q <= r_crit ^ r_count[CountW-1];
      end
    end

    assign low_data = low_rdata[DATA_W-1:0];
    assign low_user = low_rdata[DATA_W+:Lanes];
    assign low_resp = axi_resp_e'(low_rdata[DATA_W+Lanes+:2]);

    assign beat_valid = upper_q;
    assign beat_slice = upper_id_q[EntryW-1:MSHR_W];

    // The worse of the two halves is reported, DECERR over SLVERR.
    always_comb begin
      beat        = '0;
      beat.mshr   = upper_id_q[MSHR_W-1:0];
      beat.beat   = upper_beat_q;
      beat.last   = upper_last_q;
      beat.data   = {upper_data_q, low_data};
      beat.poison = {upper_user_q, low_user};
      if (low_resp == RESP_DECERR || upper_resp_q == RESP_DECERR) begin
        beat.resp = RESP_DECERR;
      end else if (low_resp == RESP_SLVERR || upper_resp_q == RESP_SLVERR) begin
        beat.resp = RESP_SLVERR;
      end else begin
        beat.resp = RESP_OKAY;
      end
    end
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(ar_hold_a,
              arvalid_o && !arready_i |=> arvalid_o && $stable(arid_o) && $stable(araddr_o))
  `SLC_ASSERT(r_always_taken_a, active_i |-> rready_o)
  `SLC_ASSERT(ar_copy_a, arvalid_o == ar_valid_q)
  `SLC_ASSERT(r_slice_range_a, r_valid_q |-> int'(r_slice) < NUM_SLICES)
  `SLC_ASSERT(r_mshr_range_a, r_valid_q |-> int'(r_mshr) < MSHRS)
  `SLC_ASSERT(r_last_position_a,
              r_valid_q |-> r_last_q == (r_count == CountW'(MemBeats - 1)))
  // verilog_format: on

  if (IdW < M_ID_W) begin : g_id_check
    // verilog_format: off
    `SLC_ASSERT(r_id_width_a, rvalid_i && active_i |-> rid_i[M_ID_W-1:IdW] == '0)
    // verilog_format: on
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_check
    // verilog_format: off
    `SLC_ASSERT(fill_req_hold_a,
                fill_req_valid_i[slice] && !fill_req_ready_o[slice]
                |=> fill_req_valid_i[slice] && $stable(fill_req_i[slice]))
    // verilog_format: on
  end

endmodule
