// Crossbar between the request ports and the slices, laid out as its request and response halves.
module slc_xbar
  import slc_pkg::*;
#(
  parameter int unsigned NUM_PORTS  = 4,
  parameter int unsigned NUM_SLICES = 8
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,  // first stage of the crossbar's reset tree

  // PORT SIDE
  input  logic     [NUM_PORTS-1:0]                 port_rd_valid_i,
  output logic     [NUM_PORTS-1:0]                 port_rd_ready_o,
  input  rd_req_t  [NUM_PORTS-1:0]                 port_rd_i,
  input  logic     [NUM_PORTS-1:0][SLICE_W-1:0]    port_rd_slice_i,
  input  logic     [NUM_PORTS-1:0]                 port_wr_valid_i,
  output logic     [NUM_PORTS-1:0]                 port_wr_ready_o,
  input  wr_beat_t [NUM_PORTS-1:0]                 port_wr_i,
  input  logic     [NUM_PORTS-1:0][SLICE_W-1:0]    port_wr_slice_i,
  output logic     [NUM_PORTS-1:0]                 port_rsp_valid_o,
  output rd_rsp_t  [NUM_PORTS-1:0]                 port_rsp_o,
  output logic     [NUM_PORTS-1:0]                 port_ack_valid_o,
  output wr_ack_t  [NUM_PORTS-1:0]                 port_ack_o,

  // SLICE SIDE
  output logic     [NUM_SLICES-1:0]                slice_rd_valid_o,
  output rd_req_t  [NUM_SLICES-1:0]                slice_rd_o,
  input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rd_credit_i,
  output logic     [NUM_SLICES-1:0]                slice_wr_valid_o,
  output wr_beat_t [NUM_SLICES-1:0]                slice_wr_o,
  input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_wr_credit_i,
  input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rsp_valid_i,
  input  rd_rsp_t  [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rsp_i,
  output logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rsp_ready_o,
  input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_ack_valid_i,
  input  wr_ack_t  [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_ack_i,
  output logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_ack_ready_o
);

  slc_xbar_req #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_SLICES (NUM_SLICES)
  ) u_req (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .port_rd_valid_i   (port_rd_valid_i),
    .port_rd_ready_o   (port_rd_ready_o),
    .port_rd_i         (port_rd_i),
    .port_rd_slice_i   (port_rd_slice_i),
    .port_wr_valid_i   (port_wr_valid_i),
    .port_wr_ready_o   (port_wr_ready_o),
    .port_wr_i         (port_wr_i),
    .port_wr_slice_i   (port_wr_slice_i),
    .slice_rd_valid_o  (slice_rd_valid_o),
    .slice_rd_o        (slice_rd_o),
    .slice_rd_credit_i (slice_rd_credit_i),
    .slice_wr_valid_o  (slice_wr_valid_o),
    .slice_wr_o        (slice_wr_o),
    .slice_wr_credit_i (slice_wr_credit_i)
  );

  slc_xbar_rsp #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_SLICES (NUM_SLICES)
  ) u_rsp (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .slice_rsp_valid_i (slice_rsp_valid_i),
    .slice_rsp_i       (slice_rsp_i),
    .slice_rsp_ready_o (slice_rsp_ready_o),
    .slice_ack_valid_i (slice_ack_valid_i),
    .slice_ack_i       (slice_ack_i),
    .slice_ack_ready_o (slice_ack_ready_o),
    .port_rsp_valid_o  (port_rsp_valid_o),
    .port_rsp_o        (port_rsp_o),
    .port_ack_valid_o  (port_ack_valid_o),
    .port_ack_o        (port_ack_o)
  );

endmodule
