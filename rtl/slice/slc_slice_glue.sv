// Slice glue: maintenance, request, response, ack and error units of one slice.
module slc_slice_glue
  import slc_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,  // slice reset, before the glue's own leaf

  // CROSSBAR
  input  logic                          rd_req_valid_i,
  input  rd_req_t                       rd_req_i,
  output logic    [NUM_PORTS-1:0]       rd_credit_o,
  input  logic                          wr_valid_i,
  input  wr_beat_t                      wr_i,
  output logic    [NUM_PORTS-1:0]       wr_credit_o,
  output logic    [NUM_PORTS-1:0]       rd_rsp_valid_o,
  output rd_rsp_t [NUM_PORTS-1:0]       rd_rsp_o,
  input  logic    [NUM_PORTS-1:0]       rd_rsp_ready_i,
  output logic    [NUM_PORTS-1:0]       wr_ack_valid_o,
  output wr_ack_t [NUM_PORTS-1:0]       wr_ack_o,
  input  logic    [NUM_PORTS-1:0]       wr_ack_ready_i,

  // TAG PIPELINE
  output logic                          req_valid_o,
  input  logic                          req_ready_i,
  output req_t                          req_o,
  output req_fields_t                   req_fields_o,
  output logic                          maint_valid_o,
  input  logic                          maint_ready_i,
  output maint_op_t                     maint_o,
  output logic                          init_done_o,
  output logic                          maint_keeper_o,
  input  commit_t                       commit_i,
  input  logic                          ack_valid_i,
  input  wr_ack_t                       ack_i,

  // DATA UNIT
  output logic                          wdb_we_o,
  output logic    [WDB_W-1:0]           wdb_slot_o,
  output logic                          wdb_beat_o,
  output beat_t                         wdb_o,
  input  logic                          release_valid_i,
  input  logic    [WDB_W-1:0]           release_slot_i,
  input  logic    [PORT_W-1:0]          release_port_i,
  output logic    [NUM_PORTS-1:0]       data_credit_o,
  input  logic                          data_rsp_valid_i,
  input  rd_rsp_t                       data_rsp_i,
  output logic                          data_hold_o,

  // MSHRS AND WRITE-BACKS
  input  logic                          mshr_rsp_valid_i,
  output logic                          mshr_rsp_ready_o,
  input  rd_rsp_t                       mshr_rsp_i,
  input  logic                          wb_rsp_valid_i,
  output logic                          wb_rsp_ready_o,
  input  rd_rsp_t                       wb_rsp_i,
  output flush_cmd_t                    flush_sel_o,
  output logic                          flush_mark_o,
  input  logic    [MSHRS-1:0]           mshr_marked_i,
  input  logic    [WBS-1:0]             wb_busy_i,
  output logic                          flush_wait_o,
  input  logic                          flush_grant_i,

  // ERRORS AND REGISTERS
  input  err_evt_t [ERR_SOURCES-1:0]    err_evt_i,
  output err_evt_t                      err_evt_o,
  output logic [ERR_LOST_W-1:0]         err_lost_o,
  input  flush_cmd_t                    flush_i,
  output logic                          flush_done_o,  // toggle of the last flush finished
  input  walk_cfg_t                     walk_cfg_i,
  output logic                          walk_late_o
);

  `include "slc_assert.svh"

  // RESET LEAF
  logic rst_n;

  slc_rst_stage u_rst_stage (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // REQUESTS
  slc_slice_req #(
    .NUM_PORTS(NUM_PORTS)
  ) u_req (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .rd_req_valid_i  (rd_req_valid_i),
    .rd_req_i        (rd_req_i),
    .rd_credit_o     (rd_credit_o),
    .wr_valid_i      (wr_valid_i),
    .wr_i            (wr_i),
    .wdb_we_o        (wdb_we_o),
    .wdb_slot_o      (wdb_slot_o),
    .wdb_beat_o      (wdb_beat_o),
    .wdb_o           (wdb_o),
    .release_valid_i (release_valid_i),
    .release_slot_i  (release_slot_i),
    .req_valid_o     (req_valid_o),
    .req_ready_i     (req_ready_i),
    .req_o           (req_o),
    .fields_o        (req_fields_o)
  );

  // WRITE CREDITS
  // The data unit's release is registered here, so the credit leaves a flop a cycle later.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wr_credit_o <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        wr_credit_o[port] <= release_valid_i && (release_port_i == PORT_W'(port));
      end
    end
  end

  // MAINTENANCE
  slc_maint u_maint (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .maint_valid_o (maint_valid_o),
    .maint_ready_i (maint_ready_i),
    .maint_o       (maint_o),
    .init_done_o   (init_done_o),
    .commit_i      (commit_i),
    .walk_cfg_i    (walk_cfg_i),
    .walk_late_o   (walk_late_o),
    .flush_i       (flush_i),
    .flush_sel_o   (flush_sel_o),
    .flush_mark_o  (flush_mark_o),
    .flush_done_o  (flush_done_o),
    .mshr_marked_i (mshr_marked_i),
    .wb_busy_i     (wb_busy_i),
    .flush_wait_o  (flush_wait_o),
    .flush_grant_i (flush_grant_i),
    .maint_keeper_o (maint_keeper_o)
  );

  // RESPONSES AND ACKS
  slc_slice_rsp #(
    .NUM_PORTS(NUM_PORTS)
  ) u_rsp (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .data_credit_o       (data_credit_o),
    .data_valid_i        (data_rsp_valid_i),
    .data_rsp_i          (data_rsp_i),
    .data_hold_o         (data_hold_o),
    .mshr_valid_i        (mshr_rsp_valid_i),
    .mshr_ready_o        (mshr_rsp_ready_o),
    .mshr_rsp_i          (mshr_rsp_i),
    .wb_valid_i          (wb_rsp_valid_i),
    .wb_ready_o          (wb_rsp_ready_o),
    .wb_rsp_i            (wb_rsp_i),
    .rd_rsp_valid_o      (rd_rsp_valid_o),
    .rd_rsp_o            (rd_rsp_o),
    .rd_rsp_ready_i      (rd_rsp_ready_i)
  );

  slc_slice_ack #(
    .NUM_PORTS(NUM_PORTS)
  ) u_ack (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .ack_valid_i    (ack_valid_i),
    .ack_i          (ack_i),
    .wr_ack_valid_o (wr_ack_valid_o),
    .wr_ack_o       (wr_ack_o),
    .wr_ack_ready_i (wr_ack_ready_i)
  );

  // ERROR EVENTS
  slc_slice_err #(
    .SOURCES(ERR_SOURCES)
  ) u_err (
    .clk_i  (clk_i),
    .rst_ni (rst_n),
    .evt_i  (err_evt_i),
    .evt_o  (err_evt_o),
    .lost_o (err_lost_o)
  );

  // ASSERTIONS
  `SLC_ASSERT(one_write_credit_a, $onehot0(wr_credit_o))

endmodule
