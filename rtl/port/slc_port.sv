// AXI4 request port: splits bursts into line ops and returns R and B in AXI order.
module slc_port
  import slc_pkg::*;
#(
  parameter int unsigned DATA_W     = 256,
  parameter int unsigned PORT_INDEX = 0,
  parameter int unsigned SLICE_BITS = 3,
  localparam int unsigned StrbW = DATA_W / 8,
  localparam int unsigned LaneW = DATA_W / 64
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,          // first stage of the port's reset tree
  input  logic                  enable_i,        // low while the slices initialize

  // AW CHANNEL
  input  logic                  awvalid_i,
  output logic                  awready_o,
  input  logic [S_ID_W-1:0]     awid_i,
  input  logic [PA_W-1:0]       awaddr_i,
  input  logic [AXLEN_W-1:0]    awlen_i,
  input  logic [AXSIZE_W-1:0]   awsize_i,
  input  logic [1:0]            awburst_i,
  input  logic                  awlock_i,
  input  logic [3:0]            awcache_i,
  input  logic [2:0]            awprot_i,
  input  logic [3:0]            awqos_i,
  input  logic [3:0]            awregion_i,
  input  logic [AXUSER_W-1:0]   awuser_i,

  // W CHANNEL
  input  logic                  wvalid_i,
  output logic                  wready_o,
  input  logic [DATA_W-1:0]     wdata_i,
  input  logic [StrbW-1:0]      wstrb_i,
  input  logic                  wlast_i,
  input  logic [LaneW-1:0]      wuser_i,

  // B CHANNEL
  output logic                  bvalid_o,
  input  logic                  bready_i,
  output logic [S_ID_W-1:0]     bid_o,
  output logic [1:0]            bresp_o,

  // AR CHANNEL
  input  logic                  arvalid_i,
  output logic                  arready_o,
  input  logic [S_ID_W-1:0]     arid_i,
  input  logic [PA_W-1:0]       araddr_i,
  input  logic [AXLEN_W-1:0]    arlen_i,
  input  logic [AXSIZE_W-1:0]   arsize_i,
  input  logic [1:0]            arburst_i,
  input  logic                  arlock_i,
  input  logic [3:0]            arcache_i,
  input  logic [2:0]            arprot_i,
  input  logic [3:0]            arqos_i,
  input  logic [3:0]            arregion_i,
  input  logic [AXUSER_W-1:0]   aruser_i,

  // R CHANNEL
  output logic                  rvalid_o,
  input  logic                  rready_i,
  output logic [S_ID_W-1:0]     rid_o,
  output logic [DATA_W-1:0]     rdata_o,
  output logic [1:0]            rresp_o,
  output logic                  rlast_o,
  output logic [LaneW-1:0]      ruser_o,

  // CROSSBAR
  output logic                  rd_req_valid_o,
  input  logic                  rd_req_ready_i,
  output rd_req_t               rd_req_o,
  output logic [SLICE_W-1:0]    rd_req_slice_o,
  output logic                  wr_valid_o,
  input  logic                  wr_ready_i,
  output wr_beat_t              wr_o,
  output logic [SLICE_W-1:0]    wr_slice_o,
  input  logic                  rd_rsp_valid_i,
  input  rd_rsp_t               rd_rsp_i,
  input  logic                  wr_ack_valid_i,
  input  wr_ack_t               wr_ack_i
);

  `include "slc_assert.svh"

  // RESET AND ENABLE
  // The enable is registered under the port's own leaf, so AWREADY, WREADY
  // and ARREADY are low whenever the port logic is in reset, whatever the
  // stage that resets the enable's source.
  logic rst_n;
  logic enable_q;

  slc_rst_stage u_rst_stage (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
    end
  end

  // AxCACHE, AxPROT, AxQOS and AxREGION are accepted and ignored
  logic unused_attributes;
  assign unused_attributes = ^{awcache_i, awprot_i, awqos_i, awregion_i,
                               arcache_i, arprot_i, arqos_i, arregion_i};

  slc_port_rd #(
    .DATA_W     (DATA_W),
    .PORT_INDEX (PORT_INDEX),
    .SLICE_BITS (SLICE_BITS)
  ) u_rd (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .enable_i       (enable_q),
    .arvalid_i      (arvalid_i),
    .arready_o      (arready_o),
    .arid_i         (arid_i),
    .araddr_i       (araddr_i),
    .arlen_i        (arlen_i),
    .arsize_i       (arsize_i),
    .arburst_i      (arburst_i),
    .arlock_i       (arlock_i),
    .aruser_i       (aruser_i),
    .rvalid_o       (rvalid_o),
    .rready_i       (rready_i),
    .rid_o          (rid_o),
    .rdata_o        (rdata_o),
    .rresp_o        (rresp_o),
    .rlast_o        (rlast_o),
    .ruser_o        (ruser_o),
    .rd_req_valid_o (rd_req_valid_o),
    .rd_req_ready_i (rd_req_ready_i),
    .rd_req_o       (rd_req_o),
    .rd_req_slice_o (rd_req_slice_o),
    .rd_rsp_valid_i (rd_rsp_valid_i),
    .rd_rsp_i       (rd_rsp_i)
  );

  slc_port_wr #(
    .DATA_W     (DATA_W),
    .PORT_INDEX (PORT_INDEX),
    .SLICE_BITS (SLICE_BITS)
  ) u_wr (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .enable_i       (enable_q),
    .awvalid_i      (awvalid_i),
    .awready_o      (awready_o),
    .awid_i         (awid_i),
    .awaddr_i       (awaddr_i),
    .awlen_i        (awlen_i),
    .awsize_i       (awsize_i),
    .awburst_i      (awburst_i),
    .awlock_i       (awlock_i),
    .awuser_i       (awuser_i),
    .wvalid_i       (wvalid_i),
    .wready_o       (wready_o),
    .wdata_i        (wdata_i),
    .wstrb_i        (wstrb_i),
    .wlast_i        (wlast_i),
    .wuser_i        (wuser_i),
    .bvalid_o       (bvalid_o),
    .bready_i       (bready_i),
    .bid_o          (bid_o),
    .bresp_o        (bresp_o),
    .wr_valid_o     (wr_valid_o),
    .wr_ready_i     (wr_ready_i),
    .wr_o           (wr_o),
    .wr_slice_o     (wr_slice_o),
    .wr_ack_valid_i (wr_ack_valid_i),
    .wr_ack_i       (wr_ack_i)
  );

  // MASTER PROTOCOL CHECKS
  localparam logic [AXSIZE_W-1:0] MaxSize = AXSIZE_W'($clog2(StrbW));

  function automatic logic legal_burst(logic [11:0] addr, logic [AXLEN_W-1:0] len,
                                       logic [AXSIZE_W-1:0] size, logic [1:0] burst);
    logic [12:0] aligned;
    logic [12:0] bytes;
    aligned = {1'b0, addr & (12'hFFF << size)};
    bytes   = (13'(len) + 13'd1) << size;
    case (burst)
      BURST_FIXED: return (size <= MaxSize) && (len < 8'd16);
      BURST_INCR:  return (size <= MaxSize) && (aligned + bytes <= 13'h1000);
      BURST_WRAP:  return (size <= MaxSize) && (aligned[11:0] == addr) &&
                          ((len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15));
      default:     return 1'b0;
    endcase
  endfunction

  // verilog_format: off
  `SLC_ASSERT(ar_legal_a, arvalid_i |-> legal_burst(araddr_i[11:0], arlen_i, arsize_i, arburst_i))
  `SLC_ASSERT(aw_legal_a, awvalid_i |-> legal_burst(awaddr_i[11:0], awlen_i, awsize_i, awburst_i))
  `SLC_ASSERT(ar_stable_a,
              arvalid_i && !arready_o |=> arvalid_i && $stable({arid_i, araddr_i, arlen_i, arsize_i,
                                                                arburst_i, arlock_i, aruser_i}))
  `SLC_ASSERT(aw_stable_a,
              awvalid_i && !awready_o |=> awvalid_i && $stable({awid_i, awaddr_i, awlen_i, awsize_i,
                                                                awburst_i, awlock_i, awuser_i}))
  `SLC_ASSERT(w_stable_a,
              wvalid_i && !wready_o |=> wvalid_i && $stable({wdata_i, wstrb_i, wlast_i, wuser_i}))

  // PORT OUTPUT CHECKS
  `SLC_ASSERT(no_handshake_disabled_a, !enable_q |-> !arready_o && !awready_o && !wready_o)
  // The check starts at the second clock edge, because until the first one
  // the flops may still hold their power-up values.
  `SLC_ASSERT_INIT(no_handshake_in_reset_a,
                   1'b1 ##1 !rst_n |-> !arready_o && !awready_o && !wready_o)
  `SLC_ASSERT(r_stable_a,
              rvalid_o && !rready_i |=> rvalid_o && $stable({rid_o, rdata_o, rresp_o, rlast_o, ruser_o}))
  `SLC_ASSERT(rd_req_stable_a,
              rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable({rd_req_o, rd_req_slice_o}))
  `SLC_ASSERT(wr_stable_a,
              wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable({wr_o, wr_slice_o}))
  // verilog_format: on

endmodule
