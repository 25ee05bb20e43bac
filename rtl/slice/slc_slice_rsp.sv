// Per-port read response queues of a slice, fed by hit reads, MSHR targets and forwards.
module slc_slice_rsp
  import slc_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4,
  parameter int unsigned DEPTH     = 8,  // beats per port, also the array entries per port
  parameter int unsigned SPARE     = 1   // entries per port kept for MSHR and write-back beats
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // SOURCES
  output logic [NUM_PORTS-1:0]          data_credit_o, // an entry goes back to the data unit
  input  logic                          data_valid_i,  // sent with a credit
  input  rd_rsp_t                       data_rsp_i,
  output logic                          data_hold_o,   // asks the data unit for a free cycle
  input  logic                          mshr_valid_i,
  output logic                          mshr_ready_o,
  input  rd_rsp_t                       mshr_rsp_i,
  input  logic                          wb_valid_i,
  output logic                          wb_ready_o,
  input  rd_rsp_t                       wb_rsp_i,

  // TO THE CROSSBAR
  output logic    [NUM_PORTS-1:0]       rd_rsp_valid_o,
  output rd_rsp_t [NUM_PORTS-1:0]       rd_rsp_o,
  input  logic    [NUM_PORTS-1:0]       rd_rsp_ready_i
);

  `include "slc_assert.svh"

  // The array holds a full queue, because a head can leave in a cycle in which no array
  // word reaches it, and a push in that cycle must still find a slot.
  localparam int unsigned Capacity = DEPTH;
  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned CreditW = $clog2(Capacity + 1);
  localparam int unsigned GapWait = 7;  // hold to free slot at the push, plus one
  localparam int unsigned GapW = $clog2(GapWait + 1);
  localparam int unsigned PortIdxW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned AddrW = $clog2(NUM_PORTS * DEPTH);

  // The queue gives the port, so entries leave it out.
  typedef struct packed {
    logic [RB_SLOT_W-1:0]      slot;
    logic                      beat;
    logic                      last;
    axi_resp_e                 resp;
    logic [BEAT_W-1:0]         data;
    logic [WORDS_PER_BEAT-1:0] poison;
  } entry_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic entry_t entry_of(rd_rsp_t rsp);
    entry_t entry;
    entry.slot   = rsp.slot;
    entry.beat   = rsp.beat;
    entry.last   = rsp.last;
    entry.resp   = rsp.resp;
    entry.data   = rsp.data;
    entry.poison = rsp.poison;
    return entry;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  rd_rsp_t                             other_rsp;
  logic                                other_wb;
  logic                                other_go;
  logic                                prefer_wb_q;
  logic                                push_valid;
  logic [PORT_W-1:0]                   push_port;
  entry_t                              push_entry;

  logic   [NUM_PORTS-1:0]              head_valid_q;
  entry_t [NUM_PORTS-1:0]              head_q;
  logic   [NUM_PORTS-1:0][CountW-1:0]  stored_q;      // entries in the array
  logic   [NUM_PORTS-1:0][PtrW-1:0]    read_ptr_q;
  logic   [NUM_PORTS-1:0][PtrW-1:0]    write_ptr_q;
  logic   [NUM_PORTS-1:0][CreditW-1:0] spare_q;       // free entries kept for the other sources
  logic   [NUM_PORTS-1:0][CreditW-1:0] owed_q;        // free entries not yet sent to the data unit
  logic   [NUM_PORTS-1:0]              credit_q;
  logic                                fetch_q;       // array word for fetch_port_q arrives
  logic   [PortIdxW-1:0]               fetch_port_q;
  logic   [PortIdxW-1:0]               turn_q;

  logic   [NUM_PORTS-1:0]              pop;
  logic   [NUM_PORTS-1:0]              pop_spare;     // the freed entry is kept for the other sources
  logic   [NUM_PORTS-1:0]              credit_send;
  logic   [NUM_PORTS-1:0]              head_open;
  logic   [NUM_PORTS-1:0]              load;
  logic   [NUM_PORTS-1:0]              take;
  entry_t                              head_source;
  logic   [NUM_PORTS-1:0]              direct;
  logic   [NUM_PORTS-1:0]              store;
  logic   [NUM_PORTS-1:0]              head_valid_d;
  logic   [NUM_PORTS-1:0]              waiting;
  logic   [NUM_PORTS-1:0]              starving;
  logic                                read_valid;
  logic   [PortIdxW-1:0]               read_port;
  entry_t                              ram_rdata;

  // LANDINGS
  // The MSHR input has one landing entry, and its ready is the entry's empty flag. An
  // accepted beat goes straight to the arbiter and is landed only if it loses.
  logic    mshr_land_valid_q;
  rd_rsp_t mshr_land_q;
  logic    mshr_valid;
  rd_rsp_t mshr_rsp;
  logic    wb_valid;
  rd_rsp_t wb_rsp;
  logic    mshr_spare;
  logic    wb_spare;
  logic    mshr_ok;
  logic    wb_ok;
  logic    mshr_go;
  logic    wb_go;

  assign mshr_ready_o = !mshr_land_valid_q;
  assign mshr_valid   = mshr_land_valid_q || mshr_valid_i;
  assign mshr_rsp     = mshr_land_valid_q ? mshr_land_q : mshr_rsp_i;

  // Forwarded beats are read from the write-back line buffer at the far corner and arrive
  // too late for the arbiter, so every one is landed first. Two entries with a registered
  // ready keep one beat per cycle.
  localparam int unsigned WbLandings = 2;
  localparam int unsigned WbCountW = $clog2(WbLandings + 1);

  rd_rsp_t [WbLandings-1:0] wb_land_q;
  logic    [WbCountW-1:0]   wb_count_q;
  logic    [WbCountW-1:0]   wb_count_d;
  logic                     wb_write_q;
  logic                     wb_read_q;
  logic                     wb_ready_q;
  logic                     wb_take;

  assign wb_take    = wb_valid_i && wb_ready_q;
  assign wb_count_d = wb_count_q + WbCountW'(wb_take) - WbCountW'(wb_go);
  assign wb_ready_o = wb_ready_q;
  assign wb_valid   = (wb_count_q != '0);
  assign wb_rsp     = wb_land_q[wb_read_q];

  always_comb begin
    mshr_spare = 1'b0;
    wb_spare   = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (mshr_rsp.port == PORT_W'(port)) mshr_spare = (spare_q[port] != '0);
      if (wb_rsp.port == PORT_W'(port)) wb_spare = (spare_q[port] != '0);
    end
  end

  // OTHER SOURCES
  // MSHR targets and forwards take the cycles without a hit beat, alternating between them,
  // and need a spare entry of their port.
  assign mshr_ok   = mshr_valid && mshr_spare;
  assign wb_ok     = wb_valid && wb_spare;
  assign other_wb  = wb_ok && (!mshr_ok || prefer_wb_q);
  assign other_go  = !data_valid_i && (mshr_ok || wb_ok);
  assign other_rsp = other_wb ? wb_rsp : mshr_rsp;
  assign mshr_go   = other_go && !other_wb;
  assign wb_go     = other_go && other_wb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_land_valid_q <= 1'b0;
      prefer_wb_q       <= 1'b0;
      wb_count_q        <= '0;
      wb_write_q        <= 1'b0;
      wb_read_q         <= 1'b0;
      wb_ready_q        <= 1'b1;
    end else begin
      mshr_land_valid_q <= mshr_valid && !mshr_go;
      if (other_go) prefer_wb_q <= !other_wb;
      wb_count_q <= wb_count_d;
      if (wb_take) wb_write_q <= !wb_write_q;
      if (wb_go) wb_read_q <= !wb_read_q;
      wb_ready_q <= (wb_count_d < WbCountW'(WbLandings));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!mshr_land_valid_q) mshr_land_q <= mshr_rsp_i;
    for (int unsigned entry = 0; entry < WbLandings; entry++) begin
      if (wb_take && (wb_write_q == 1'(entry))) wb_land_q[entry] <= wb_rsp_i;
    end
  end

  // FREE SLOT REQUEST
  // A source that lost to a hit beat while its port had a spare entry asks the data unit
  // to leave out one hit beat. The gap arrives six cycles later, so the request is not
  // repeated before then.
  logic            lost;
  logic            hold_q;
  logic [GapW-1:0] gap_wait_q;

  assign lost = data_valid_i && (mshr_ok || wb_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      gap_wait_q <= '0;
    end else begin
      hold_q <= lost && (gap_wait_q == '0);
      if (lost && (gap_wait_q == '0)) begin
        gap_wait_q <= GapW'(GapWait);
      end else if (gap_wait_q != '0) begin
        gap_wait_q <= gap_wait_q - 1'b1;
      end
    end
  end

  assign data_hold_o = hold_q;

  assign push_valid = data_valid_i || other_go;
  assign push_port  = data_valid_i ? data_rsp_i.port : other_rsp.port;
  assign push_entry = entry_of(data_valid_i ? data_rsp_i : other_rsp);

  // QUEUE CONTROL
  // A beat goes straight to an open head when nothing older is stored, so an unloaded
  // response leaves in the cycle after its push as from a flop FIFO. The heads share
  // one source, so a beat that meets an array word for another head is stored instead.
  // The array word wins because a stream of beats to one port must not starve the others.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign pop[port]       = head_valid_q[port] && rd_rsp_ready_i[port];
    assign head_open[port] = !head_valid_q[port] || pop[port];
    assign load[port]      = fetch_q && (fetch_port_q == PortIdxW'(port)) && head_open[port];
    assign direct[port]    = push_valid && (push_port == PORT_W'(port)) && head_open[port] &&
                             (stored_q[port] == '0) && !(|load);
    assign take[port]      = direct[port] || load[port];
    assign store[port]     = push_valid && (push_port == PORT_W'(port)) && !direct[port];
    assign head_valid_d[port] = load[port] || direct[port] || (head_valid_q[port] && !pop[port]);

    // CREDITS
    // The data unit counts its own credits and gets every freed entry back from a flop,
    // except those that refill the spare entries of the other sources.
    assign pop_spare[port]   = pop[port] && (spare_q[port] < CreditW'(SPARE));
    assign credit_send[port] = (owed_q[port] != '0) || (pop[port] && !pop_spare[port]);

    // The read choice sees registered state only, because the pops come late from the
    // crossbar. It counts a word in flight as loaded, and if that word is dropped the
    // choice finds the port again in the next cycle.
    assign waiting[port]  = stored_q[port] > CountW'(fetch_q && (fetch_port_q == PortIdxW'(port)));
    assign starving[port] = waiting[port] && !head_valid_q[port];
  end

  // ARRAY READ
  // One read per cycle. An empty head is served first, otherwise the read fetches the
  // next word for a head that may leave next cycle, taking the ports in turn. A word
  // that finds its head still full is dropped and read again later. Only the address
  // step of a word loaded in this cycle depends on the pops.
  always_comb begin
    logic [NUM_PORTS-1:0] want;
    want       = (|starving) ? starving : waiting;
    read_valid = |want;
    read_port  = '0;
    for (int unsigned offset = NUM_PORTS; offset > 0; offset--) begin
      logic [PortIdxW-1:0] port;
      port = turn_q + PortIdxW'(offset - 1);
      if (want[port]) read_port = port;
    end
  end

  slc_ram_1r1w #(
    .WIDTH ($bits(entry_t)),
    .DEPTH (NUM_PORTS * DEPTH),
    .MACRO (1'b1)
  ) u_ram (
    .clk_i   (clk_i),
    .we_i    (|store),
    .waddr_i (AddrW'({push_port, write_ptr_q[PortIdxW'(push_port)]})),
    .wdata_i (push_entry),
    .re_i    (read_valid),
    .raddr_i (AddrW'({read_port, read_ptr_q[read_port] + PtrW'(load[read_port])})),
    .rdata_o (ram_rdata)
  );

  // QUEUE STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      stored_q     <= '0;
      read_ptr_q   <= '0;
      write_ptr_q  <= '0;
      spare_q      <= {NUM_PORTS{CreditW'(SPARE)}};
      owed_q       <= {NUM_PORTS{CreditW'(Capacity - SPARE)}};
      credit_q     <= '0;
      fetch_q      <= 1'b0;
      fetch_port_q <= '0;
      turn_q       <= '0;
    end else begin
      fetch_q      <= read_valid;
      fetch_port_q <= read_port;
      if (read_valid) turn_q <= read_port + 1'b1;
      head_valid_q <= head_valid_d;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (store[port]) write_ptr_q[port] <= write_ptr_q[port] + 1'b1;
        if (load[port]) read_ptr_q[port] <= read_ptr_q[port] + 1'b1;
        stored_q[port] <= stored_q[port] + CountW'(store[port]) - CountW'(load[port]);
        spare_q[port]  <= spare_q[port] + CreditW'(pop_spare[port]) -
                          CreditW'(other_go && (other_rsp.port == PORT_W'(port)));
        owed_q[port]   <= owed_q[port] + CreditW'(pop[port] && !pop_spare[port]) -
                          CreditW'(credit_send[port]);
        credit_q[port] <= credit_send[port];
      end
    end
  end

  assign data_credit_o = credit_q;

  // HEADS
  assign head_source = (|direct) ? push_entry : ram_rdata;

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (take[port]) head_q[port] <= head_source;
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      rd_rsp_valid_o[port]       = head_valid_q[port];
      rd_rsp_o[port].port        = PORT_W'(port);
      rd_rsp_o[port].slot        = head_q[port].slot;
      rd_rsp_o[port].beat        = head_q[port].beat;
      rd_rsp_o[port].last        = head_q[port].last;
      rd_rsp_o[port].resp        = head_q[port].resp;
      rd_rsp_o[port].data        = head_q[port].data;
      rd_rsp_o[port].poison      = head_q[port].poison;
    end
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT_INIT(depth_power_of_two_a, DEPTH == (1 << PtrW))
  `SLC_ASSERT(one_push_a, !(data_valid_i && other_go))
  `SLC_ASSERT(push_port_known_a, push_valid |-> 32'(push_port) < NUM_PORTS)
  `SLC_ASSERT(load_into_open_head_a, fetch_q && !load[fetch_port_q] |->
                                     head_valid_q[fetch_port_q] && !pop[fetch_port_q])
  `SLC_ASSERT(mshr_land_kept_a, mshr_land_valid_q && !mshr_go |=> $stable(mshr_land_q))
  `SLC_ASSERT(wb_land_kept_a, wb_valid && !wb_go |=> $stable(wb_rsp))
  `SLC_ASSERT(wb_ready_a, wb_ready_q == (wb_count_q < WbCountW'(WbLandings)))
  `SLC_ASSERT(wb_in_range_a, wb_count_q <= WbCountW'(WbLandings))
  `SLC_COVER(mshr_landed_c, mshr_valid_i && mshr_ready_o && !mshr_go)
  `SLC_COVER(mshr_landing_leaves_c, mshr_land_valid_q && mshr_go)
  `SLC_COVER(both_landed_c, mshr_land_valid_q && wb_valid)
  `SLC_COVER(mshr_straight_c, mshr_valid_i && mshr_ready_o && mshr_go)
  `SLC_COVER(wb_full_c, wb_count_q == WbCountW'(WbLandings))
  `SLC_COVER(wb_streams_c, wb_take && wb_go)
  `SLC_COVER(hold_sent_c, hold_q)
  // verilog_format: on
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_assert
    // verilog_format: off
    `SLC_ASSERT(data_has_slot_a, data_valid_i && (data_rsp_i.port == PORT_W'(port)) |->
                                 (32'(head_valid_q[port]) + 32'(stored_q[port]) < Capacity))
    `SLC_ASSERT(entries_in_range_a, 32'(spare_q[port]) + 32'(owed_q[port]) + 32'(credit_q[port]) +
                                    32'(head_valid_q[port]) + 32'(stored_q[port]) <= Capacity)
    `SLC_ASSERT(spare_in_range_a, spare_q[port] <= CreditW'(SPARE))
    `SLC_ASSERT(no_overflow_a, store[port] |-> stored_q[port] < CountW'(DEPTH))
    `SLC_ASSERT(head_order_a, direct[port] |-> !load[port])
    `SLC_COVER(spare_used_c, spare_q[port] == '0)
    // verilog_format: on
  end

endmodule
