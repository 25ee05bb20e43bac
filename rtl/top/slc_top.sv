// System-level cache top: request ports, crossbar, slices, memory ports and registers.
module slc_top
  import slc_pkg::*;
#(
  parameter variant_e VARIANT = VARIANT_SLC8,
  localparam int unsigned NumPorts = num_ports(VARIANT),
  localparam int unsigned NumSlices = num_slices(VARIANT),
  localparam int unsigned NumMemPorts = num_mem_ports(VARIANT),
  localparam int unsigned DataW = port_data_width(VARIANT),
  localparam int unsigned StrbW = DataW / 8,
  localparam int unsigned LaneW = DataW / 64
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // REQUEST PORTS (AXI4 slave)
  input  logic [NumPorts-1:0]                  s_awvalid_i,
  output logic [NumPorts-1:0]                  s_awready_o,
  input  logic [NumPorts-1:0][S_ID_W-1:0]      s_awid_i,
  input  logic [NumPorts-1:0][PA_W-1:0]        s_awaddr_i,
  input  logic [NumPorts-1:0][AXLEN_W-1:0]     s_awlen_i,
  input  logic [NumPorts-1:0][AXSIZE_W-1:0]    s_awsize_i,
  input  logic [NumPorts-1:0][1:0]             s_awburst_i,
  input  logic [NumPorts-1:0]                  s_awlock_i,
  input  logic [NumPorts-1:0][3:0]             s_awcache_i,
  input  logic [NumPorts-1:0][2:0]             s_awprot_i,
  input  logic [NumPorts-1:0][3:0]             s_awqos_i,
  input  logic [NumPorts-1:0][3:0]             s_awregion_i,
  input  logic [NumPorts-1:0][AXUSER_W-1:0]    s_awuser_i,
  input  logic [NumPorts-1:0]                  s_wvalid_i,
  output logic [NumPorts-1:0]                  s_wready_o,
  input  logic [NumPorts-1:0][DataW-1:0]       s_wdata_i,
  input  logic [NumPorts-1:0][StrbW-1:0]       s_wstrb_i,
  input  logic [NumPorts-1:0]                  s_wlast_i,
  input  logic [NumPorts-1:0][LaneW-1:0]       s_wuser_i,
  output logic [NumPorts-1:0]                  s_bvalid_o,
  input  logic [NumPorts-1:0]                  s_bready_i,
  output logic [NumPorts-1:0][S_ID_W-1:0]      s_bid_o,
  output logic [NumPorts-1:0][1:0]             s_bresp_o,
  input  logic [NumPorts-1:0]                  s_arvalid_i,
  output logic [NumPorts-1:0]                  s_arready_o,
  input  logic [NumPorts-1:0][S_ID_W-1:0]      s_arid_i,
  input  logic [NumPorts-1:0][PA_W-1:0]        s_araddr_i,
  input  logic [NumPorts-1:0][AXLEN_W-1:0]     s_arlen_i,
  input  logic [NumPorts-1:0][AXSIZE_W-1:0]    s_arsize_i,
  input  logic [NumPorts-1:0][1:0]             s_arburst_i,
  input  logic [NumPorts-1:0]                  s_arlock_i,
  input  logic [NumPorts-1:0][3:0]             s_arcache_i,
  input  logic [NumPorts-1:0][2:0]             s_arprot_i,
  input  logic [NumPorts-1:0][3:0]             s_arqos_i,
  input  logic [NumPorts-1:0][3:0]             s_arregion_i,
  input  logic [NumPorts-1:0][AXUSER_W-1:0]    s_aruser_i,
  output logic [NumPorts-1:0]                  s_rvalid_o,
  input  logic [NumPorts-1:0]                  s_rready_i,
  output logic [NumPorts-1:0][S_ID_W-1:0]      s_rid_o,
  output logic [NumPorts-1:0][DataW-1:0]       s_rdata_o,
  output logic [NumPorts-1:0][1:0]             s_rresp_o,
  output logic [NumPorts-1:0]                  s_rlast_o,
  output logic [NumPorts-1:0][LaneW-1:0]       s_ruser_o,

  // MEMORY PORTS (AXI4 master)
  output logic [NumMemPorts-1:0]               m_awvalid_o,
  input  logic [NumMemPorts-1:0]               m_awready_i,
  output logic [NumMemPorts-1:0][M_ID_W-1:0]   m_awid_o,
  output logic [NumMemPorts-1:0][PA_W-1:0]     m_awaddr_o,
  output logic [NumMemPorts-1:0][AXLEN_W-1:0]  m_awlen_o,
  output logic [NumMemPorts-1:0][AXSIZE_W-1:0] m_awsize_o,
  output logic [NumMemPorts-1:0][1:0]          m_awburst_o,
  output logic [NumMemPorts-1:0]               m_wvalid_o,
  input  logic [NumMemPorts-1:0]               m_wready_i,
  output logic [NumMemPorts-1:0][DataW-1:0]    m_wdata_o,
  output logic [NumMemPorts-1:0][StrbW-1:0]    m_wstrb_o,
  output logic [NumMemPorts-1:0]               m_wlast_o,
  output logic [NumMemPorts-1:0][LaneW-1:0]    m_wuser_o,
  input  logic [NumMemPorts-1:0]               m_bvalid_i,
  output logic [NumMemPorts-1:0]               m_bready_o,
  input  logic [NumMemPorts-1:0][M_ID_W-1:0]   m_bid_i,
  input  logic [NumMemPorts-1:0][1:0]          m_bresp_i,
  output logic [NumMemPorts-1:0]               m_arvalid_o,
  input  logic [NumMemPorts-1:0]               m_arready_i,
  output logic [NumMemPorts-1:0][M_ID_W-1:0]   m_arid_o,
  output logic [NumMemPorts-1:0][PA_W-1:0]     m_araddr_o,
  output logic [NumMemPorts-1:0][AXLEN_W-1:0]  m_arlen_o,
  output logic [NumMemPorts-1:0][AXSIZE_W-1:0] m_arsize_o,
  output logic [NumMemPorts-1:0][1:0]          m_arburst_o,
  input  logic [NumMemPorts-1:0]               m_rvalid_i,
  output logic [NumMemPorts-1:0]               m_rready_o,
  input  logic [NumMemPorts-1:0][M_ID_W-1:0]   m_rid_i,
  input  logic [NumMemPorts-1:0][DataW-1:0]    m_rdata_i,
  input  logic [NumMemPorts-1:0][1:0]          m_rresp_i,
  input  logic [NumMemPorts-1:0]               m_rlast_i,
  input  logic [NumMemPorts-1:0][LaneW-1:0]    m_ruser_i,

  // REGISTERS (APB4)
  input  logic                                 apb_psel_i,
  input  logic                                 apb_penable_i,
  input  logic                                 apb_pwrite_i,
  input  logic [APB_ADDR_W-1:0]                apb_paddr_i,
  input  logic [APB_DATA_W-1:0]                apb_pwdata_i,
  input  logic [APB_DATA_W/8-1:0]              apb_pstrb_i,
  input  logic [2:0]                           apb_pprot_i,
  output logic [APB_DATA_W-1:0]                apb_prdata_o,
  output logic                                 apb_pready_o,
  output logic                                 apb_pslverr_o,
  output logic                                 irq_o
);

  `include "slc_assert.svh"

  localparam int unsigned SliceBits = slice_bits(VARIANT);
  localparam int unsigned SlicesPerMem = NumSlices / NumMemPorts;
  localparam bit HasStamp = decay_present(VARIANT);

  // RESET TREE
  // The synchronizer feeds one first stage per region, and every unit holds
  // the second stage that drives its own flops.
  logic                   rst_root_n;
  logic [NumPorts-1:0]    port_rst_n;
  logic                   xbar_rst_n;
  logic [NumMemPorts-1:0] mem_rst_n;
  logic                   regs_rst_n;
  logic [NumSlices-1:0]   slice_rst_n;

  slc_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_root_n)
  );

  slc_rst_stage u_rst_xbar (
    .clk_i  (clk_i),
    .rst_ni (rst_root_n),
    .rst_no (xbar_rst_n)
  );

  slc_rst_stage u_rst_regs (
    .clk_i  (clk_i),
    .rst_ni (rst_root_n),
    .rst_no (regs_rst_n)
  );

  // INITIALIZATION
  // The flop sits between the slices and the ports for distance and belongs
  // to the registers, so it has a leaf of its own under their first stage.
  logic                 init_rst_n;
  logic [NumSlices-1:0] slice_init_done;
  logic                 init_done_q;

  slc_rst_stage u_rst_init (
    .clk_i  (clk_i),
    .rst_ni (regs_rst_n),
    .rst_no (init_rst_n)
  );

  always_ff @(posedge clk_i or negedge init_rst_n) begin
    if (!init_rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &slice_init_done;
    end
  end

  // PORT <-> CROSSBAR
  logic    [NumPorts-1:0]              port_rd_valid;
  logic    [NumPorts-1:0]              port_rd_ready;
  rd_req_t [NumPorts-1:0]              port_rd;
  logic    [NumPorts-1:0][SLICE_W-1:0] port_rd_slice;
  logic    [NumPorts-1:0]              port_wr_valid;
  logic    [NumPorts-1:0]              port_wr_ready;
  wr_beat_t [NumPorts-1:0]             port_wr;
  logic    [NumPorts-1:0][SLICE_W-1:0] port_wr_slice;
  logic    [NumPorts-1:0]              port_rsp_valid;
  rd_rsp_t [NumPorts-1:0]              port_rsp;
  logic    [NumPorts-1:0]              port_ack_valid;
  wr_ack_t [NumPorts-1:0]              port_ack;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    slc_rst_stage u_rst_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_root_n),
      .rst_no (port_rst_n[port])
    );

    slc_port #(
      .DATA_W     (DataW),
      .PORT_INDEX (port),
      .SLICE_BITS (SliceBits)
    ) u_port (
      .clk_i          (clk_i),
      .rst_ni         (port_rst_n[port]),
      .enable_i       (init_done_q),
      .awvalid_i      (s_awvalid_i[port]),
      .awready_o      (s_awready_o[port]),
      .awid_i         (s_awid_i[port]),
      .awaddr_i       (s_awaddr_i[port]),
      .awlen_i        (s_awlen_i[port]),
      .awsize_i       (s_awsize_i[port]),
      .awburst_i      (s_awburst_i[port]),
      .awlock_i       (s_awlock_i[port]),
      .awcache_i      (s_awcache_i[port]),
      .awprot_i       (s_awprot_i[port]),
      .awqos_i        (s_awqos_i[port]),
      .awregion_i     (s_awregion_i[port]),
      .awuser_i       (s_awuser_i[port]),
      .wvalid_i       (s_wvalid_i[port]),
      .wready_o       (s_wready_o[port]),
      .wdata_i        (s_wdata_i[port]),
      .wstrb_i        (s_wstrb_i[port]),
      .wlast_i        (s_wlast_i[port]),
      .wuser_i        (s_wuser_i[port]),
      .bvalid_o       (s_bvalid_o[port]),
      .bready_i       (s_bready_i[port]),
      .bid_o          (s_bid_o[port]),
      .bresp_o        (s_bresp_o[port]),
      .arvalid_i      (s_arvalid_i[port]),
      .arready_o      (s_arready_o[port]),
      .arid_i         (s_arid_i[port]),
      .araddr_i       (s_araddr_i[port]),
      .arlen_i        (s_arlen_i[port]),
      .arsize_i       (s_arsize_i[port]),
      .arburst_i      (s_arburst_i[port]),
      .arlock_i       (s_arlock_i[port]),
      .arcache_i      (s_arcache_i[port]),
      .arprot_i       (s_arprot_i[port]),
      .arqos_i        (s_arqos_i[port]),
      .arregion_i     (s_arregion_i[port]),
      .aruser_i       (s_aruser_i[port]),
      .rvalid_o       (s_rvalid_o[port]),
      .rready_i       (s_rready_i[port]),
      .rid_o          (s_rid_o[port]),
      .rdata_o        (s_rdata_o[port]),
      .rresp_o        (s_rresp_o[port]),
      .rlast_o        (s_rlast_o[port]),
      .ruser_o        (s_ruser_o[port]),
      .rd_req_valid_o (port_rd_valid[port]),
      .rd_req_ready_i (port_rd_ready[port]),
      .rd_req_o       (port_rd[port]),
      .rd_req_slice_o (port_rd_slice[port]),
      .wr_valid_o     (port_wr_valid[port]),
      .wr_ready_i     (port_wr_ready[port]),
      .wr_o           (port_wr[port]),
      .wr_slice_o     (port_wr_slice[port]),
      .rd_rsp_valid_i (port_rsp_valid[port]),
      .rd_rsp_i       (port_rsp[port]),
      .wr_ack_valid_i (port_ack_valid[port]),
      .wr_ack_i       (port_ack[port])
    );
  end

  // CROSSBAR <-> SLICES
  logic     [NumSlices-1:0]                slice_rd_valid;
  rd_req_t  [NumSlices-1:0]                slice_rd;
  logic     [NumSlices-1:0][NumPorts-1:0]  slice_rd_credit;
  logic     [NumSlices-1:0]                slice_wr_valid;
  wr_beat_t [NumSlices-1:0]                slice_wr;
  logic     [NumSlices-1:0][NumPorts-1:0]  slice_wr_credit;
  logic     [NumSlices-1:0][NumPorts-1:0]  slice_rsp_valid;
  rd_rsp_t  [NumSlices-1:0][NumPorts-1:0]  slice_rsp;
  logic     [NumSlices-1:0][NumPorts-1:0]  slice_rsp_ready;
  logic     [NumSlices-1:0][NumPorts-1:0]  slice_ack_valid;
  wr_ack_t  [NumSlices-1:0][NumPorts-1:0]  slice_ack;
  logic     [NumSlices-1:0][NumPorts-1:0]  slice_ack_ready;

  slc_xbar #(
    .NUM_PORTS  (NumPorts),
    .NUM_SLICES (NumSlices)
  ) u_xbar (
    .clk_i              (clk_i),
    .rst_ni             (xbar_rst_n),
    .port_rd_valid_i    (port_rd_valid),
    .port_rd_ready_o    (port_rd_ready),
    .port_rd_i          (port_rd),
    .port_rd_slice_i    (port_rd_slice),
    .port_wr_valid_i    (port_wr_valid),
    .port_wr_ready_o    (port_wr_ready),
    .port_wr_i          (port_wr),
    .port_wr_slice_i    (port_wr_slice),
    .port_rsp_valid_o   (port_rsp_valid),
    .port_rsp_o         (port_rsp),
    .port_ack_valid_o   (port_ack_valid),
    .port_ack_o         (port_ack),
    .slice_rd_valid_o   (slice_rd_valid),
    .slice_rd_o         (slice_rd),
    .slice_rd_credit_i  (slice_rd_credit),
    .slice_wr_valid_o   (slice_wr_valid),
    .slice_wr_o         (slice_wr),
    .slice_wr_credit_i  (slice_wr_credit),
    .slice_rsp_valid_i  (slice_rsp_valid),
    .slice_rsp_i        (slice_rsp),
    .slice_rsp_ready_o  (slice_rsp_ready),
    .slice_ack_valid_i  (slice_ack_valid),
    .slice_ack_i        (slice_ack),
    .slice_ack_ready_o  (slice_ack_ready)
  );

  // PARTITIONS AND REGISTERS
  part_tables_t                        tables;
  occ_evt_t     [NumSlices-1:0]        occ_evt;
  err_evt_t     [NumSlices-1:0]        err_evt;
  logic                                shadow_we;
  logic         [PART_W-1:0]           shadow_index;
  part_entry_t                         shadow_wdata;
  part_entry_t  [PARTS-1:0]            shadow;
  logic                                commit;
  logic         [PARTS-1:0][OCC_W-1:0] occupancy;
  logic         [PARTS-1:0][COUNT_W-1:0] rd_hits;
  logic         [PARTS-1:0][COUNT_W-1:0] rd_misses;
  logic                                inexact;
  flush_cmd_t                          flush_cmd;
  logic         [NumSlices-1:0]        flush_done;
  walk_cfg_t                           walk_cfg;
  logic         [NumSlices-1:0]        walk_late;
  logic         [NumSlices-1:0]        pass_start;
  logic         [NumSlices-1:0][ERR_LOST_W-1:0] err_lost;

  slc_part #(
    .NUM_SLICES (NumSlices),
    .HAS_DECAY  (HasStamp)
  ) u_part (
    .clk_i          (clk_i),
    .rst_ni         (regs_rst_n),
    .shadow_we_i    (shadow_we),
    .shadow_index_i (shadow_index),
    .shadow_i       (shadow_wdata),
    .shadow_o       (shadow),
    .commit_i       (commit),
    .tables_o       (tables),
    .pass_start_i   (pass_start),
    .occ_evt_i      (occ_evt),
    .occupancy_o    (occupancy),
    .rd_hits_o      (rd_hits),
    .rd_misses_o    (rd_misses),
    .inexact_o      (inexact)
  );

  slc_csr #(
    .VARIANT(VARIANT)
  ) u_csr (
    .clk_i          (clk_i),
    .rst_ni         (regs_rst_n),
    .psel_i         (apb_psel_i),
    .penable_i      (apb_penable_i),
    .pwrite_i       (apb_pwrite_i),
    .paddr_i        (apb_paddr_i),
    .pwdata_i       (apb_pwdata_i),
    .pstrb_i        (apb_pstrb_i),
    .pprot_i        (apb_pprot_i),
    .prdata_o       (apb_prdata_o),
    .pready_o       (apb_pready_o),
    .pslverr_o      (apb_pslverr_o),
    .shadow_we_o    (shadow_we),
    .shadow_index_o (shadow_index),
    .shadow_o       (shadow_wdata),
    .shadow_i       (shadow),
    .commit_o       (commit),
    .version_i      (tables.version),
    .occupancy_i    (occupancy),
    .rd_hits_i      (rd_hits),
    .rd_misses_i    (rd_misses),
    .inexact_i      (inexact),
    .init_done_i    (init_done_q),
    .flush_o        (flush_cmd),
    .flush_done_i   (flush_done),
    .walk_cfg_o     (walk_cfg),
    .walk_late_i    (walk_late),
    .err_evt_i      (err_evt),
    .err_lost_i     (err_lost),
    .irq_o          (irq_o)
  );

  // SLICES AND MEMORY PORTS
  logic       [NumSlices-1:0] fill_req_valid;
  logic       [NumSlices-1:0] fill_req_ready;
  fill_req_t  [NumSlices-1:0] fill_req;
  logic       [NumSlices-1:0] fill_valid;
  fill_beat_t [NumSlices-1:0] fill;
  logic       [NumSlices-1:0] wb_valid;
  logic       [NumSlices-1:0] wb_ready;
  wb_beat_t   [NumSlices-1:0] wb;
  logic       [NumSlices-1:0] wb_ack_valid;
  wb_ack_t    [NumSlices-1:0] wb_ack;

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    slc_rst_stage u_rst_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_root_n),
      .rst_no (slice_rst_n[slice])
    );

    slc_slice #(
      .NUM_PORTS   (NumPorts),
      .SLICE_BITS  (SliceBits),
      .HAS_STAMP   (HasStamp)
    ) u_slice (
      .clk_i            (clk_i),
      .rst_ni           (slice_rst_n[slice]),
      .slice_index_i    (SLICE_W'(slice)),
      .rd_req_valid_i   (slice_rd_valid[slice]),
      .rd_req_i         (slice_rd[slice]),
      .rd_credit_o      (slice_rd_credit[slice]),
      .wr_valid_i       (slice_wr_valid[slice]),
      .wr_i             (slice_wr[slice]),
      .wr_credit_o      (slice_wr_credit[slice]),
      .rd_rsp_valid_o   (slice_rsp_valid[slice]),
      .rd_rsp_o         (slice_rsp[slice]),
      .rd_rsp_ready_i   (slice_rsp_ready[slice]),
      .wr_ack_valid_o   (slice_ack_valid[slice]),
      .wr_ack_o         (slice_ack[slice]),
      .wr_ack_ready_i   (slice_ack_ready[slice]),
      .fill_req_valid_o (fill_req_valid[slice]),
      .fill_req_ready_i (fill_req_ready[slice]),
      .fill_req_o       (fill_req[slice]),
      .fill_valid_i     (fill_valid[slice]),
      .fill_i           (fill[slice]),
      .wb_valid_o       (wb_valid[slice]),
      .wb_ready_i       (wb_ready[slice]),
      .wb_o             (wb[slice]),
      .wb_ack_valid_i   (wb_ack_valid[slice]),
      .wb_ack_i         (wb_ack[slice]),
      .tables_i         (tables),
      .occ_evt_o        (occ_evt[slice]),
      .err_evt_o        (err_evt[slice]),
      .flush_i          (flush_cmd),
      .flush_done_o     (flush_done[slice]),
      .walk_cfg_i       (walk_cfg),
      .walk_late_o      (walk_late[slice]),
      .pass_start_o     (pass_start[slice]),
      .err_lost_o       (err_lost[slice]),
      .init_done_o      (slice_init_done[slice])
    );
  end

  for (genvar mem = 0; mem < NumMemPorts; mem++) begin : g_mem
    localparam int unsigned First = mem * SlicesPerMem;

    slc_rst_stage u_rst_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_root_n),
      .rst_no (mem_rst_n[mem])
    );

    slc_mem #(
      .DATA_W     (DataW),
      .NUM_SLICES (SlicesPerMem)
    ) u_mem (
      .clk_i            (clk_i),
      .rst_ni           (mem_rst_n[mem]),
      .fill_req_valid_i (fill_req_valid[First+:SlicesPerMem]),
      .fill_req_ready_o (fill_req_ready[First+:SlicesPerMem]),
      .fill_req_i       (fill_req[First+:SlicesPerMem]),
      .fill_valid_o     (fill_valid[First+:SlicesPerMem]),
      .fill_o           (fill[First+:SlicesPerMem]),
      .wb_valid_i       (wb_valid[First+:SlicesPerMem]),
      .wb_ready_o       (wb_ready[First+:SlicesPerMem]),
      .wb_i             (wb[First+:SlicesPerMem]),
      .wb_ack_valid_o   (wb_ack_valid[First+:SlicesPerMem]),
      .wb_ack_o         (wb_ack[First+:SlicesPerMem]),
      .awvalid_o        (m_awvalid_o[mem]),
      .awready_i        (m_awready_i[mem]),
      .awid_o           (m_awid_o[mem]),
      .awaddr_o         (m_awaddr_o[mem]),
      .awlen_o          (m_awlen_o[mem]),
      .awsize_o         (m_awsize_o[mem]),
      .awburst_o        (m_awburst_o[mem]),
      .wvalid_o         (m_wvalid_o[mem]),
      .wready_i         (m_wready_i[mem]),
      .wdata_o          (m_wdata_o[mem]),
      .wstrb_o          (m_wstrb_o[mem]),
      .wlast_o          (m_wlast_o[mem]),
      .wuser_o          (m_wuser_o[mem]),
      .bvalid_i         (m_bvalid_i[mem]),
      .bready_o         (m_bready_o[mem]),
      .bid_i            (m_bid_i[mem]),
      .bresp_i          (m_bresp_i[mem]),
      .arvalid_o        (m_arvalid_o[mem]),
      .arready_i        (m_arready_i[mem]),
      .arid_o           (m_arid_o[mem]),
      .araddr_o         (m_araddr_o[mem]),
      .arlen_o          (m_arlen_o[mem]),
      .arsize_o         (m_arsize_o[mem]),
      .arburst_o        (m_arburst_o[mem]),
      .rvalid_i         (m_rvalid_i[mem]),
      .rready_o         (m_rready_o[mem]),
      .rid_i            (m_rid_i[mem]),
      .rdata_i          (m_rdata_i[mem]),
      .rresp_i          (m_rresp_i[mem]),
      .rlast_i          (m_rlast_i[mem]),
      .ruser_i          (m_ruser_i[mem])
    );
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(no_request_before_init_a,
              !init_done_q |-> (s_awready_o == '0) && (s_arready_o == '0) && (s_wready_o == '0))
  // verilog_format: on

endmodule
