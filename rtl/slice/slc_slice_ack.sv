// Per-port write ack queues of a slice, kept in one RAM with a head register per port.
module slc_slice_ack
  import slc_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4,
  parameter int unsigned DEPTH     = WR_SLOTS
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          ack_valid_i,
  input  wr_ack_t                       ack_i,
  output logic    [NUM_PORTS-1:0]       wr_ack_valid_o,
  output wr_ack_t [NUM_PORTS-1:0]       wr_ack_o,
  input  logic    [NUM_PORTS-1:0]       wr_ack_ready_i
);

  `include "slc_assert.svh"

  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned PortIdxW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned AddrW = $clog2(NUM_PORTS * DEPTH);

  // The queue gives the port, so entries keep only the slot and the response.
  typedef struct packed {
    logic [WR_SLOT_W-1:0] slot;
    axi_resp_e            resp;
  } entry_t;

  logic    [NUM_PORTS-1:0]             head_valid_q;
  wr_ack_t [NUM_PORTS-1:0]             head_q;
  logic    [NUM_PORTS-1:0]             fetch_q;       // RAM read for this port in flight
  logic    [NUM_PORTS-1:0][PtrW-1:0]   read_ptr_q;
  logic    [NUM_PORTS-1:0][PtrW-1:0]   write_ptr_q;
  logic    [NUM_PORTS-1:0][CountW-1:0] stored_q;      // entries in the RAM
  logic    [NUM_PORTS-1:0]             pop;
  logic    [NUM_PORTS-1:0]             head_free;
  logic    [NUM_PORTS-1:0]             direct;
  logic    [NUM_PORTS-1:0]             store;
  logic    [NUM_PORTS-1:0]             refill_want;
  logic    [NUM_PORTS-1:0]             refill;
  logic    [PortIdxW-1:0]              refill_port;
  logic                                refill_valid;
  logic    [PortIdxW-1:0]              fetch_port_q;
  entry_t                              ram_wdata;
  entry_t                              ram_rdata;

  // A head is free when empty or popped this cycle and no RAM read is on its way to it.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign pop[port]       = head_valid_q[port] && wr_ack_ready_i[port];
    assign head_free[port] = (!head_valid_q[port] || pop[port]) && !fetch_q[port];
    assign direct[port]    = ack_valid_i && (ack_i.port == PORT_W'(port)) &&
                             head_free[port] && (stored_q[port] == '0);
    assign store[port]     = ack_valid_i && (ack_i.port == PORT_W'(port)) && !direct[port];
    assign refill_want[port] = head_free[port] && (stored_q[port] != '0);
  end

  // REFILL
  // One RAM read per cycle, lowest port first. Acks enter at one per cycle in total, so
  // a port that loses waits at most a few cycles.
  always_comb begin
    refill_port  = '0;
    refill_valid = |refill_want;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (refill_want[port]) refill_port = PortIdxW'(port);
    end
    refill = '0;
    if (refill_valid) refill[refill_port] = 1'b1;
  end

  assign ram_wdata.slot = ack_i.slot;
  assign ram_wdata.resp = ack_i.resp;

  slc_ram_1r1w #(
    .WIDTH ($bits(entry_t)),
    .DEPTH (NUM_PORTS * DEPTH),
    .MACRO (1'b1)
  ) u_ram (
    .clk_i   (clk_i),
    .we_i    (|store),
    .waddr_i (AddrW'({ack_i.port, write_ptr_q[PortIdxW'(ack_i.port)]})),
    .wdata_i (ram_wdata),
    .re_i    (refill_valid),
    .raddr_i (AddrW'({refill_port, read_ptr_q[refill_port]})),
    .rdata_o (ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      fetch_q      <= '0;
      read_ptr_q   <= '0;
      write_ptr_q  <= '0;
      stored_q     <= '0;
      fetch_port_q <= '0;
    end else begin
      fetch_q      <= refill;
      fetch_port_q <= refill_port;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (fetch_q[port] || direct[port]) begin
          head_valid_q[port] <= 1'b1;
        end else if (pop[port]) begin
          head_valid_q[port] <= 1'b0;
        end
        if (store[port]) write_ptr_q[port] <= write_ptr_q[port] + 1'b1;
        if (refill[port]) read_ptr_q[port] <= read_ptr_q[port] + 1'b1;
        stored_q[port] <= stored_q[port] + CountW'(store[port]) - CountW'(refill[port]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (direct[port]) begin
        head_q[port] <= ack_i;
      end else if (fetch_q[port]) begin
        head_q[port].port <= PORT_W'(port);
        head_q[port].slot <= ram_rdata.slot;
        head_q[port].resp <= ram_rdata.resp;
      end
    end
  end

  assign wr_ack_valid_o = head_valid_q;
  assign wr_ack_o       = head_q;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(ack_port_known_a, ack_valid_i |-> 32'(ack_i.port) < NUM_PORTS)
  `SLC_ASSERT(fetch_port_a, fetch_q != '0 |-> fetch_q[fetch_port_q])
  // verilog_format: on
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_assert
    // verilog_format: off
    `SLC_ASSERT(no_overflow_a, store[port] |-> stored_q[port] < CountW'(DEPTH))
    `SLC_ASSERT(fetch_fills_empty_a, fetch_q[port] |-> !head_valid_q[port])
    // verilog_format: on
  end

endmodule
