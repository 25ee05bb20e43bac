// Slice request side: read request queues, write ingress and the arbiter in front of the tag pipeline.
module slc_slice_req
  import slc_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4,
  localparam int unsigned WdbLines = NUM_PORTS * WR_CREDITS
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // FROM THE CROSSBAR
  input  logic                  rd_req_valid_i,
  input  rd_req_t               rd_req_i,
  output logic [NUM_PORTS-1:0]  rd_credit_o,
  input  logic                  wr_valid_i,
  input  wr_beat_t              wr_i,

  // WRITE DATA BUFFER
  output logic                  wdb_we_o,
  output logic [WDB_W-1:0]      wdb_slot_o,
  output logic                  wdb_beat_o,
  output beat_t                 wdb_o,
  input  logic                  release_valid_i,
  input  logic [WDB_W-1:0]      release_slot_i,

  // TO THE TAG PIPELINE
  output logic                  req_valid_o,
  input  logic                  req_ready_i,
  output req_t                  req_o,
  output req_fields_t           fields_o      // read by the tag pipeline at issue
);

  `include "slc_assert.svh"

  localparam int unsigned RdEntries = NUM_PORTS * RD_CREDITS;
  localparam int unsigned RdPtrW = $clog2(RD_CREDITS);
  localparam int unsigned RdCountW = $clog2(RD_CREDITS + 1);
  localparam int unsigned PortIdxW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned RdAddrW = $clog2(RdEntries);
  localparam int unsigned Requesters = 2 * NUM_PORTS;
  localparam int unsigned ReqIdxW = $clog2(Requesters);
  localparam int unsigned WdbIdxW = (WdbLines > 1) ? $clog2(WdbLines) : 1;

  typedef struct packed {
    wr_hdr_t hdr;
    logic    full_line;
  } wr_entry_t;

  typedef struct packed {
    req_t        req;
    req_fields_t fields;
  } request_t;

  // READ REQUEST QUEUES
  // One RAM holds the queues of all ports, as the crossbar delivers at most one request
  // per cycle.
  logic [NUM_PORTS-1:0][RdPtrW-1:0]   rd_head_q;
  logic [NUM_PORTS-1:0][RdPtrW-1:0]   rd_tail_q;
  logic [NUM_PORTS-1:0][RdCountW-1:0] rd_count_q;
  logic [NUM_PORTS-1:0]               rd_push;
  logic [NUM_PORTS-1:0]               rd_pop;
  logic                               rd_ram_re;
  logic [RdAddrW-1:0]                 rd_ram_raddr;
  rd_req_t                            rd_ram_rdata;
  logic                               bypass;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      rd_push[port] = rd_req_valid_i && !bypass && (rd_req_i.port == PORT_W'(port));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_head_q  <= '0;
      rd_tail_q  <= '0;
      rd_count_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (rd_push[port]) rd_tail_q[port] <= rd_tail_q[port] + 1'b1;
        if (rd_pop[port]) rd_head_q[port] <= rd_head_q[port] + 1'b1;
        rd_count_q[port] <= rd_count_q[port] + RdCountW'(rd_push[port]) - RdCountW'(rd_pop[port]);
      end
    end
  end

  slc_ram_1r1w #(
    .WIDTH ($bits(rd_req_t)),
    .DEPTH (RdEntries),
    .MACRO (1'b1)
  ) u_rd_ram (
    .clk_i   (clk_i),
    .we_i    (rd_req_valid_i && !bypass),
    .waddr_i (RdAddrW'({rd_req_i.port, rd_tail_q[PortIdxW'(rd_req_i.port)]})),
    .wdata_i (rd_req_i),
    .re_i    (rd_ram_re),
    .raddr_i (rd_ram_raddr),
    .rdata_o (rd_ram_rdata)
  );

  // WRITE INGRESS
  // Beats of one line op arrive back to back, so one open slot is enough.
  logic [WdbLines-1:0]  free_q;
  logic                 open_q;
  logic [WDB_W-1:0]     open_slot_q;
  logic                 open_full_q;
  logic [WDB_W-1:0]     alloc_slot;
  logic [WDB_W-1:0]     beat_slot;
  logic                 beat_full;
  logic                 line_done;
  wr_entry_t            line_entry;

  always_comb begin
    alloc_slot = '0;
    for (int slot = WdbLines - 1; slot >= 0; slot--) begin
      if (free_q[slot]) alloc_slot = WDB_W'(slot);
    end
  end

  assign beat_slot = open_q ? open_slot_q : alloc_slot;
  assign beat_full = (&wr_i.strb) && (!open_q || open_full_q);
  assign line_done = wr_valid_i && wr_i.last;

  // The beat is written into the buffer from a register, a cycle after it arrives.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdb_we_o <= 1'b0;
    end else begin
      wdb_we_o <= wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      wdb_slot_o   <= beat_slot;
      wdb_beat_o   <= wr_i.beat;
      wdb_o.data   <= wr_i.data;
      wdb_o.strb   <= wr_i.strb;
      wdb_o.poison <= wr_i.poison;
    end
  end

  assign line_entry.hdr       = wr_i.hdr;
  assign line_entry.full_line = beat_full && (wr_i.hdr.beat_mask == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q      <= '1;
      open_q      <= 1'b0;
      open_slot_q <= '0;
      open_full_q <= 1'b0;
    end else begin
      if (wr_valid_i) begin
        open_q      <= !wr_i.last;
        open_slot_q <= beat_slot;
        open_full_q <= beat_full;
      end
      for (int unsigned slot = 0; slot < WdbLines; slot++) begin
        if (wr_valid_i && !open_q && alloc_slot == WDB_W'(slot)) free_q[slot] <= 1'b0;
        if (release_valid_i && release_slot_i == WDB_W'(slot)) free_q[slot] <= 1'b1;
      end
    end
  end

  // Headers are kept per buffer line, and each port queues its complete lines in order.
  logic [NUM_PORTS-1:0]                wq_push;
  logic [NUM_PORTS-1:0]                wq_push_ready;
  logic [NUM_PORTS-1:0]                wq_pop;
  logic [NUM_PORTS-1:0]                wq_valid;
  logic [NUM_PORTS-1:0][WDB_W-1:0]     wq_slot;
  logic                                hdr_re;
  logic [WDB_W-1:0]                    hdr_raddr;
  wr_entry_t                           hdr_rdata;

  slc_ram_1r1w #(
    .WIDTH ($bits(wr_entry_t)),
    .DEPTH (WdbLines),
    .MACRO (1'b1)
  ) u_hdr_ram (
    .clk_i   (clk_i),
    .we_i    (line_done),
    .waddr_i (WdbIdxW'(beat_slot)),
    .wdata_i (line_entry),
    .re_i    (hdr_re),
    .raddr_i (WdbIdxW'(hdr_raddr)),
    .rdata_o (hdr_rdata)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_wq
    assign wq_push[port] = line_done && (wr_i.hdr.port == PORT_W'(port));

    slc_fifo #(
      .T     (logic [WDB_W-1:0]),
      .DEPTH (WR_CREDITS)
    ) u_fifo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (wq_push[port]),
      .push_ready_o (wq_push_ready[port]),
      .push_data_i  (beat_slot),
      .pop_valid_o  (wq_valid[port]),
      .pop_ready_i  (wq_pop[port]),
      .pop_data_o   (wq_slot[port]),
      // verilator lint_off PINCONNECTEMPTY
      // Write credits bound the queue, so its count is not needed.
      .count_o      ()
      // verilator lint_on PINCONNECTEMPTY
    );

    // verilog_format: off
    `SLC_ASSERT(wq_room_a, wq_push[port] |-> wq_push_ready[port])
    // verilog_format: on
  end

  // ARBITER
  // Requesters 0 to NUM_PORTS-1 are reads, the rest writes, so the pointer alternates
  // between ports and kinds.
  logic [Requesters-1:0] arb_req;
  logic [Requesters-1:0] arb_gnt;
  logic [ReqIdxW-1:0]    arb_idx;
  logic                  arb_valid;
  logic [PortIdxW-1:0]   gnt_port;
  logic                  gnt_write;
  logic                  issue;
  logic                  take;
  logic [1:0]            occupancy;   // output, hold and RAM word after this cycle's take

  // OUTPUT STAGES
  // A queued request is read from its RAM and its word lands in the output register, or in
  // the hold register when the output is still waiting. A RAM read is issued only while both
  // have room for its word.
  logic                  word_valid_q;
  logic                  word_write_q;
  logic [WDB_W-1:0]      word_slot_q;
  request_t              word;
  logic                  out_valid_q;
  request_t              out_q;
  logic                  hold_valid_q;
  request_t              hold_q;
  logic                  out_free;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_arb_req
    assign arb_req[port]             = (rd_count_q[port] != '0);
    assign arb_req[NUM_PORTS + port] = wq_valid[port];
  end

  assign take      = out_valid_q && req_ready_i;
  assign occupancy = 2'(out_valid_q) + 2'(hold_valid_q) + 2'(word_valid_q) - 2'(take);
  assign issue     = arb_valid && occupancy <= 2'd1;
  assign out_free  = !out_valid_q || take;
  assign gnt_write = (arb_idx >= ReqIdxW'(NUM_PORTS));
  assign gnt_port  = PortIdxW'(gnt_write ? arb_idx - ReqIdxW'(NUM_PORTS) : arb_idx);

  // A read arriving when nothing is queued or on its way goes straight to the output register.
  assign bypass = rd_req_valid_i && !arb_valid && occupancy == '0;

  slc_rr_arb #(
    .N(Requesters)
  ) u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (arb_req),
    .advance_i   (issue),
    .gnt_o       (arb_gnt),
    .gnt_idx_o   (arb_idx),
    .gnt_valid_o (arb_valid)
  );

  assign rd_pop = issue ? arb_gnt[NUM_PORTS-1:0] : '0;
  assign wq_pop = issue ? arb_gnt[Requesters-1:NUM_PORTS] : '0;

  assign rd_ram_re    = |rd_pop;
  assign rd_ram_raddr = RdAddrW'({gnt_port, rd_head_q[gnt_port]});
  assign hdr_re       = |wq_pop;
  assign hdr_raddr    = wq_slot[gnt_port];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_write_q <= 1'b0;
      rd_credit_o  <= '0;
    end else begin
      word_valid_q <= issue;
      if (issue) word_write_q <= gnt_write;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        rd_credit_o[port] <= rd_pop[port] || (bypass && (rd_req_i.port == PORT_W'(port)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_re) word_slot_q <= hdr_raddr;
  end

  // REQUEST TO THE TAG PIPELINE
  // A read's slot in the tag pipeline's field table is chosen there at issue.
  function automatic request_t read_request(rd_req_t read);
    request_t request;
    request                  = '0;
    request.req.line         = read.line;
    request.req.part         = read.part;
    request.req.noalloc      = read.hint == HINT_NOALLOC;
    request.req.excl         = read.excl;
    request.fields.beat_mask = read.beat_mask;
    request.fields.crit_beat = read.crit_beat;
    request.fields.hint      = read.hint;
    request.fields.port      = read.port;
    request.fields.id        = read.id;
    request.fields.rb_slot   = read.slot;
    return request;
  endfunction

  function automatic request_t write_request(wr_entry_t entry, logic [WDB_W-1:0] slot);
    request_t request;
    request                  = '0;
    request.req.write        = 1'b1;
    request.req.full_line    = entry.full_line;
    request.req.line         = entry.hdr.line;
    request.req.part         = entry.hdr.part;
    request.req.noalloc      = entry.hdr.hint == HINT_NOALLOC;
    request.req.excl         = entry.hdr.excl;
    request.req.slot         = {1'b0, slot};
    request.fields.beat_mask = entry.hdr.beat_mask;
    request.fields.hint      = entry.hdr.hint;
    request.fields.port      = entry.hdr.port;
    request.fields.id        = entry.hdr.id;
    request.fields.wr_slot   = entry.hdr.slot;
    return request;
  endfunction

  assign word = word_write_q ? write_request(hdr_rdata, word_slot_q) : read_request(rd_ram_rdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q  <= hold_valid_q || word_valid_q || bypass;
        hold_valid_q <= hold_valid_q && word_valid_q;
      end else if (word_valid_q) begin
        hold_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      if (hold_valid_q) begin
        out_q <= hold_q;
      end else if (word_valid_q) begin
        out_q <= word;
      end else if (bypass) begin
        out_q <= read_request(rd_req_i);
      end
    end
    if (word_valid_q && (hold_valid_q || !out_free)) hold_q <= word;
  end

  assign req_valid_o = out_valid_q;
  assign req_o       = out_q.req;
  assign fields_o    = out_q.fields;

  // ASSERTIONS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_assert
    // verilog_format: off
    `SLC_ASSERT(rd_credit_overflow_a,
                rd_push[port] |-> rd_count_q[port] < RdCountW'(RD_CREDITS))
    // verilog_format: on
  end
  // verilog_format: off
  `SLC_ASSERT(wdb_line_free_a, wr_valid_i && !open_q |-> free_q != '0)
  `SLC_ASSERT(wr_port_steady_a, wr_valid_i && open_q |-> wr_i.beat != 1'b0)
  `SLC_ASSERT(release_of_used_a,
              release_valid_i |-> !free_q[WdbIdxW'(release_slot_i)])
  `SLC_ASSERT(req_stable_a, req_valid_o && !req_ready_i |=> req_valid_o && $stable(out_q))
  `SLC_ASSERT(word_has_room_a, word_valid_q && !out_free |-> !hold_valid_q)
  `SLC_ASSERT(bypass_alone_a, bypass |-> !word_valid_q && !hold_valid_q)
  // verilog_format: on

endmodule
