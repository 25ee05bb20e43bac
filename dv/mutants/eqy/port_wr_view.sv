// Write path as the crossbar sees it: the beat on wr_o is only looked at while wr_valid_o is asserted.
module port_wr_view
  import slc_pkg::*;
#(
  localparam int unsigned DataW = port_data_width(VARIANT_SLC8)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  enable_i,
  input  logic                  awvalid_i,
  output logic                  awready_o,
  input  logic [S_ID_W-1:0]     awid_i,
  input  logic [PA_W-1:0]       awaddr_i,
  input  logic [AXLEN_W-1:0]    awlen_i,
  input  logic [AXSIZE_W-1:0]   awsize_i,
  input  logic [1:0]            awburst_i,
  input  logic                  awlock_i,
  input  logic [AXUSER_W-1:0]   awuser_i,
  input  logic                  wvalid_i,
  output logic                  wready_o,
  input  logic [DataW-1:0]      wdata_i,
  input  logic [DataW/8-1:0]    wstrb_i,
  input  logic                  wlast_i,
  input  logic [DataW/64-1:0]   wuser_i,
  output logic                  bvalid_o,
  input  logic                  bready_i,
  output logic [S_ID_W-1:0]     bid_o,
  output logic [1:0]            bresp_o,
  output logic                  wr_valid_o,
  input  logic                  wr_ready_i,
  output wr_beat_t              wr_o,
  output logic [SLICE_W-1:0]    wr_slice_o,
  input  logic                  wr_ack_valid_i,
  input  wr_ack_t               wr_ack_i
);

  wr_beat_t beat;

  slc_port_wr #(
    .DATA_W(DataW)
  ) u_wr (
    .wr_o (beat),
    .*
  );

  assign wr_o = wr_valid_o ? beat : '0;

endmodule
