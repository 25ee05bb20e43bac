// Slice-to-port half of the crossbar: read responses and write acks.
module slc_xbar_rsp
  import slc_pkg::*;
#(
  parameter int unsigned NUM_PORTS  = 4,
  parameter int unsigned NUM_SLICES = 8
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,  // first stage of the crossbar's reset tree

  // SLICE SIDE
  input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rsp_valid_i,
  input  rd_rsp_t  [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rsp_i,
  output logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rsp_ready_o,
  input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_ack_valid_i,
  input  wr_ack_t  [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_ack_i,
  output logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_ack_ready_o,

  // PORT SIDE
  output logic     [NUM_PORTS-1:0]                 port_rsp_valid_o,
  output rd_rsp_t  [NUM_PORTS-1:0]                 port_rsp_o,
  output logic     [NUM_PORTS-1:0]                 port_ack_valid_o,
  output wr_ack_t  [NUM_PORTS-1:0]                 port_ack_o
);

  `include "slc_assert.svh"

  // RESET
  logic rst_n;

  slc_rst_stage u_rst_stage (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  localparam int unsigned WireStages = 2;  // slices and ports sit about 2 mm apart

  // READ RESPONSES AND WRITE ACKS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rsp
    logic    [NUM_SLICES-1:0] rsp_valid;
    rd_rsp_t [NUM_SLICES-1:0] rsp;
    logic    [NUM_SLICES-1:0] rsp_ready;
    logic    [NUM_SLICES-1:0] ack_valid;
    wr_ack_t [NUM_SLICES-1:0] ack;
    logic    [NUM_SLICES-1:0] ack_ready;

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      assign rsp_valid[slice]               = slice_rsp_valid_i[slice][port];
      assign rsp[slice]                     = slice_rsp_i[slice][port];
      assign slice_rsp_ready_o[slice][port] = rsp_ready[slice];
      assign ack_valid[slice]               = slice_ack_valid_i[slice][port];
      assign ack[slice]                     = slice_ack_i[slice][port];
      assign slice_ack_ready_o[slice][port] = ack_ready[slice];

      // verilog_format: off
      `SLC_ASSERT(rsp_port_a, rsp_valid[slice] |-> rsp[slice].port == PORT_W'(port))
      `SLC_ASSERT(ack_port_a, ack_valid[slice] |-> ack[slice].port == PORT_W'(port))
      // verilog_format: on
    end

    slc_xbar_merge #(
      .T      (rd_rsp_t),
      .N      (NUM_SLICES),
      .STAGES (WireStages)
    ) u_rsp (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .valid_i (rsp_valid),
      .data_i  (rsp),
      .ready_o (rsp_ready),
      .valid_o (port_rsp_valid_o[port]),
      .data_o  (port_rsp_o[port])
    );

    slc_xbar_merge #(
      .T      (wr_ack_t),
      .N      (NUM_SLICES),
      .STAGES (WireStages)
    ) u_ack (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .valid_i (ack_valid),
      .data_i  (ack),
      .ready_o (ack_ready),
      .valid_o (port_ack_valid_o[port]),
      .data_o  (port_ack_o[port])
    );
  end

endmodule
