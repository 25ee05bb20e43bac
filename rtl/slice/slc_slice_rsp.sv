// Per-port read response queues of a slice, fed by hit reads, MSHR targets and forwards.
module slc_slice_rsp
  import slc_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4,
  parameter int unsigned DEPTH     = 2
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // SOURCES
  input  logic                          data_valid_i,  // room was reserved at issue
  input  rd_rsp_t                       data_rsp_i,
  output logic [NUM_PORTS-1:0]          data_room_o,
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

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic [NUM_PORTS-1:0]             push;
  logic [NUM_PORTS-1:0]             push_ready;
  logic [NUM_PORTS-1:0]             pop;
  logic [NUM_PORTS-1:0][CountW-1:0] count;
  rd_rsp_t                          other_rsp;
  logic                             other_valid;
  logic                             other_wb;
  logic                             other_go;
  logic                             other_room;
  logic                             prefer_wb_q;
  logic                             starve_q;

  // OTHER SOURCES
  // MSHR targets and forwards take the cycles without a hit beat, alternating between them.
  assign other_valid = mshr_valid_i || wb_valid_i;
  assign other_wb    = wb_valid_i && (!mshr_valid_i || prefer_wb_q);
  assign other_rsp   = other_wb ? wb_rsp_i : mshr_rsp_i;
  assign other_go    = other_valid && !data_valid_i && other_room;

  always_comb begin
    other_room = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (other_rsp.port == PORT_W'(port)) other_room = push_ready[port];
    end
  end

  assign mshr_ready_o = other_go && !other_wb;
  assign wb_ready_o   = other_go && other_wb;

  // A source that lost only to a hit beat holds the next hit read back for a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_wb_q <= 1'b0;
      starve_q    <= 1'b0;
    end else begin
      if (other_go) prefer_wb_q <= !other_wb;
      starve_q <= other_valid && data_valid_i && other_room;
    end
  end

  assign data_hold_o = starve_q;

  // QUEUES
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_queue
    assign push[port] = (data_valid_i && (data_rsp_i.port == PORT_W'(port))) ||
                        (other_go && (other_rsp.port == PORT_W'(port)));
    assign pop[port]  = rd_rsp_valid_o[port] && rd_rsp_ready_i[port];

    // Room for a hit read issued now, whose beat arrives next cycle
    assign data_room_o[port] = (32'(count[port]) + 32'(push[port]) - 32'(pop[port])) < DEPTH;

    slc_fifo #(
      .T     (rd_rsp_t),
      .DEPTH (DEPTH)
    ) u_fifo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push[port]),
      .push_ready_o (push_ready[port]),
      .push_data_i  (data_valid_i ? data_rsp_i : other_rsp),
      .pop_valid_o  (rd_rsp_valid_o[port]),
      .pop_ready_i  (rd_rsp_ready_i[port]),
      .pop_data_o   (rd_rsp_o[port]),
      .count_o      (count[port])
    );

    `SLC_ASSERT(data_has_room_a, data_valid_i && (data_rsp_i.port == PORT_W'(port)) |->
                                 push_ready[port])
  end

endmodule
