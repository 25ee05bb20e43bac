// Per-port read response queues of a slice, fed by hit reads, MSHR targets and forwards.
module slc_slice_rsp
  import slc_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4,
  parameter int unsigned DEPTH     = 8   // beats per port, also the array entries per port
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // SOURCES
  input  logic                          data_reserve_i,
  input  logic [PORT_W-1:0]             data_reserve_port_i,
  output logic [NUM_PORTS-1:0]          data_room_o,
  input  logic                          data_valid_i,  // room was reserved at issue
  input  rd_rsp_t                       data_rsp_i,
  output logic                          data_hold_o,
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
  logic                                other_valid;
  logic                                other_wb;
  logic                                other_go;
  logic                                other_room;
  logic                                other_credit;
  logic                                prefer_wb_q;
  logic                                starve_q;
  logic                                push_valid;
  logic [PORT_W-1:0]                   push_port;
  entry_t                              push_entry;

  logic   [NUM_PORTS-1:0]              head_valid_q;
  entry_t [NUM_PORTS-1:0]              head_q;
  logic   [NUM_PORTS-1:0][CountW-1:0]  stored_q;      // entries in the array
  logic   [NUM_PORTS-1:0][PtrW-1:0]    read_ptr_q;
  logic   [NUM_PORTS-1:0][PtrW-1:0]    write_ptr_q;
  logic   [NUM_PORTS-1:0][CreditW-1:0] credit_q;      // slots neither used nor reserved
  logic   [NUM_PORTS-1:0][CreditW-1:0] credit_d;
  logic   [NUM_PORTS-1:0]              room_q;        // at least one credit
  logic   [NUM_PORTS-1:0]              spare_q;       // at least two credits
  logic                                fetch_q;       // array word for fetch_port_q arrives
  logic   [PortIdxW-1:0]               fetch_port_q;
  logic   [PortIdxW-1:0]               turn_q;

  logic   [NUM_PORTS-1:0]              pop;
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

  // OTHER SOURCES
  // MSHR targets and forwards take the cycles without a hit beat, alternating between them.
  assign other_valid = mshr_valid_i || wb_valid_i;
  assign other_wb    = wb_valid_i && (!mshr_valid_i || prefer_wb_q);
  assign other_rsp   = other_wb ? wb_rsp_i : mshr_rsp_i;
  assign other_go    = other_valid && !data_valid_i && other_room;

  always_comb begin
    other_room   = 1'b0;
    other_credit = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (other_rsp.port == PORT_W'(port)) begin
        other_room   = spare_q[port];
        other_credit = room_q[port];
      end
    end
  end

  assign mshr_ready_o = other_go && !other_wb;
  assign wb_ready_o   = other_go && other_wb;

  // A source that waits while its port has a credit lost to hit reads, and holds the
  // next hit read back for a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_wb_q <= 1'b0;
      starve_q    <= 1'b0;
    end else begin
      if (other_go) prefer_wb_q <= !other_wb;
      starve_q <= other_valid && !other_go && other_credit;
    end
  end

  assign data_hold_o = starve_q;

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
    // A hit read takes its credit at issue and the other sources at their push, and
    // every pop returns one. The other sources need two credits because a hit read may
    // take the last one in the same cycle.
    assign credit_d[port] = credit_q[port] -
                            CreditW'(data_reserve_i && (data_reserve_port_i == PORT_W'(port))) -
                            CreditW'(other_go && (other_rsp.port == PORT_W'(port))) +
                            CreditW'(pop[port]);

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
      credit_q     <= {NUM_PORTS{CreditW'(Capacity)}};
      room_q       <= '1;
      spare_q      <= '1;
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
        credit_q[port] <= credit_d[port];
        room_q[port]   <= (credit_d[port] != '0);
        spare_q[port]  <= (credit_d[port] > CreditW'(1));
      end
    end
  end

  assign data_room_o = room_q;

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
  // verilog_format: on
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_assert
    // verilog_format: off
    `SLC_ASSERT(reserve_has_room_a, data_reserve_i && (data_reserve_port_i == PORT_W'(port)) |->
                                    room_q[port])
    `SLC_ASSERT(data_has_slot_a, data_valid_i && (data_rsp_i.port == PORT_W'(port)) |->
                                 (32'(head_valid_q[port]) + 32'(stored_q[port]) < Capacity))
    `SLC_ASSERT(credit_in_range_a, 32'(credit_q[port]) + 32'(head_valid_q[port]) +
                                   32'(stored_q[port]) <= Capacity)
    `SLC_ASSERT(no_overflow_a, store[port] |-> stored_q[port] < CountW'(DEPTH))
    `SLC_ASSERT(head_order_a, direct[port] |-> !load[port])
    // verilog_format: on
  end

endmodule
