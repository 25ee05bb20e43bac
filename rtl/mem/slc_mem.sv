// AXI4 memory port shared by a group of slices: fills, write-backs and their responses.
module slc_mem
  import slc_pkg::*;
#(
  parameter int unsigned DATA_W     = 256,
  parameter int unsigned NUM_SLICES = 4,
  localparam int unsigned Lanes = DATA_W / 64
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,  // first stage of the memory port's reset tree

  // SLICES
  input  logic       [NUM_SLICES-1:0]     fill_req_valid_i,
  output logic       [NUM_SLICES-1:0]     fill_req_ready_o,
  input  fill_req_t  [NUM_SLICES-1:0]     fill_req_i,
  output logic       [NUM_SLICES-1:0]     fill_valid_o,
  output fill_beat_t [NUM_SLICES-1:0]     fill_o,
  input  logic       [NUM_SLICES-1:0]     wb_valid_i,
  output logic       [NUM_SLICES-1:0]     wb_ready_o,
  input  wb_beat_t   [NUM_SLICES-1:0]     wb_i,
  output logic       [NUM_SLICES-1:0]     wb_ack_valid_o,
  output wb_ack_t    [NUM_SLICES-1:0]     wb_ack_o,

  // AXI4 MASTER
  output logic                            awvalid_o,
  input  logic                            awready_i,
  output logic       [M_ID_W-1:0]         awid_o,
  output logic       [PA_W-1:0]           awaddr_o,
  output logic       [AXLEN_W-1:0]        awlen_o,
  output logic       [AXSIZE_W-1:0]       awsize_o,
  output logic       [1:0]                awburst_o,
  output logic                            wvalid_o,
  input  logic                            wready_i,
  output logic       [DATA_W-1:0]         wdata_o,
  output logic       [DATA_W/8-1:0]       wstrb_o,
  output logic                            wlast_o,
  output logic       [Lanes-1:0]          wuser_o,
  input  logic                            bvalid_i,
  output logic                            bready_o,
  input  logic       [M_ID_W-1:0]         bid_i,
  input  logic       [1:0]                bresp_i,
  output logic                            arvalid_o,
  input  logic                            arready_i,
  output logic       [M_ID_W-1:0]         arid_o,
  output logic       [PA_W-1:0]           araddr_o,
  output logic       [AXLEN_W-1:0]        arlen_o,
  output logic       [AXSIZE_W-1:0]       arsize_o,
  output logic       [1:0]                arburst_o,
  input  logic                            rvalid_i,
  output logic                            rready_o,
  input  logic       [M_ID_W-1:0]         rid_i,
  input  logic       [DATA_W-1:0]         rdata_i,
  input  logic       [1:0]                rresp_i,
  input  logic                            rlast_i,
  input  logic       [Lanes-1:0]          ruser_i
);

  `include "slc_assert.svh"

  // RESET
  logic rst_n;

  slc_rst_stage u_rst_stage (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // Nothing is taken from the slices and no R or B is accepted in the first cycle after reset.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // FILLS
  slc_mem_rd #(
    .DATA_W     (DATA_W),
    .NUM_SLICES (NUM_SLICES)
  ) u_rd (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .active_i         (active_q),
    .fill_req_valid_i (fill_req_valid_i),
    .fill_req_ready_o (fill_req_ready_o),
    .fill_req_i       (fill_req_i),
    .fill_valid_o     (fill_valid_o),
    .fill_o           (fill_o),
    .arvalid_o        (arvalid_o),
    .arready_i        (arready_i),
    .arid_o           (arid_o),
    .araddr_o         (araddr_o),
    .arlen_o          (arlen_o),
    .arsize_o         (arsize_o),
    .arburst_o        (arburst_o),
    .rvalid_i         (rvalid_i),
    .rready_o         (rready_o),
    .rid_i            (rid_i),
    .rdata_i          (rdata_i),
    .rresp_i          (rresp_i),
    .rlast_i          (rlast_i),
    .ruser_i          (ruser_i)
  );

  // WRITE-BACKS
  slc_mem_wr #(
    .DATA_W     (DATA_W),
    .NUM_SLICES (NUM_SLICES)
  ) u_wr (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .active_i       (active_q),
    .wb_valid_i     (wb_valid_i),
    .wb_ready_o     (wb_ready_o),
    .wb_i           (wb_i),
    .wb_ack_valid_o (wb_ack_valid_o),
    .wb_ack_o       (wb_ack_o),
    .awvalid_o      (awvalid_o),
    .awready_i      (awready_i),
    .awid_o         (awid_o),
    .awaddr_o       (awaddr_o),
    .awlen_o        (awlen_o),
    .awsize_o       (awsize_o),
    .awburst_o      (awburst_o),
    .wvalid_o       (wvalid_o),
    .wready_i       (wready_i),
    .wdata_o        (wdata_o),
    .wstrb_o        (wstrb_o),
    .wlast_o        (wlast_o),
    .wuser_o        (wuser_o),
    .bvalid_i       (bvalid_i),
    .bready_o       (bready_o),
    .bid_i          (bid_i),
    .bresp_i        (bresp_i)
  );

  // LINE ORDER CHECK
`ifndef SYNTHESIS
  slc_mem_order_check u_order_check (
    .clk_i     (clk_i),
    .rst_ni    (rst_n),
    .ar_fire_i (arvalid_o && arready_i),
    .arid_i    (arid_o),
    .ar_line_i (araddr_o[PA_W-1:6]),
    .r_done_i  (rvalid_i && rready_o && rlast_i),
    .rid_i     (rid_i),
    .aw_fire_i (awvalid_o && awready_i),
    .awid_i    (awid_o),
    .aw_line_i (awaddr_o[PA_W-1:6]),
    .b_fire_i  (bvalid_i && bready_o),
    .bid_i     (bid_i)
  );
`endif

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(no_slice_transfer_before_active_a,
              !active_q |-> fill_req_ready_o == '0 && wb_ready_o == '0)
  // The check starts at the second clock edge, because until the first one
  // the flops may still hold their power-up values.
  `SLC_ASSERT_INIT(no_transfer_in_reset_a,
                   1'b1 ##1 !rst_n |-> !arvalid_o && !awvalid_o && !wvalid_o && !rready_o && !bready_o)
  // verilog_format: on

endmodule
