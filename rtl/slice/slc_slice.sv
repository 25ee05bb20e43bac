// One 1 MiB cache slice: slice glue, tag pipeline, MSHRs, write-backs and data array.
module slc_slice
  import slc_pkg::*;
  import slc_data_pkg::DATA_BANK_W;
#(
  parameter int unsigned NUM_PORTS   = 4,
  parameter int unsigned SLICE_BITS  = 3,
  parameter bit          HAS_STAMP   = 1'b1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,  // first stage of the slice's reset tree
  input  logic    [SLICE_W-1:0]         slice_index_i,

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

  // MEMORY PORT
  output logic                          fill_req_valid_o,
  input  logic                          fill_req_ready_i,
  output fill_req_t                     fill_req_o,
  input  logic                          fill_valid_i,
  input  fill_beat_t                    fill_i,
  output logic                          wb_valid_o,
  input  logic                          wb_ready_i,
  output wb_beat_t                      wb_o,
  input  logic                          wb_ack_valid_i,
  input  wb_ack_t                       wb_ack_i,

  // PARTITIONS, EVENTS AND MAINTENANCE
  input  part_tables_t                  tables_i,
  output occ_evt_t                      occ_evt_o,
  output err_evt_t                      err_evt_o,
  input  flush_cmd_t                    flush_i,
  output logic                          flush_done_o,  // toggle of the last flush finished
  input  walk_cfg_t                     walk_cfg_i,
  output logic                          walk_late_o,
  output logic                          pass_start_o,
  output logic [ERR_LOST_W-1:0]         err_lost_o,
  output logic                          init_done_o
);

  `include "slc_assert.svh"

  // RESET LEAVES
  // Every unit holds its own leaf (the data unit one per bank group), so that no reset net
  // crosses the slice.

  // REQUEST SIDE
  logic             req_valid;
  logic             req_ready;
  req_t             req;
  req_fields_t      req_fields;
  logic             wdb_we;
  logic [WDB_W-1:0] wdb_slot;
  logic             wdb_beat;
  beat_t            wdb_data;
  logic             release_valid;
  logic [WDB_W-1:0] release_slot;
  logic [PORT_W-1:0] release_port;

  // TAG PIPELINE AND MAINTENANCE
  logic               install_valid;
  logic               install_ready;
  install_req_t       install;
  logic               rcw_valid;
  logic               rcw_ready;
  rcw_req_t           rcw;
  logic               maint_valid;
  logic               maint_ready;
  maint_op_t          maint;
  line_addr_t         lookup_line;
  logic [SET_W-1:0]   lookup_set;
  mshr_cam_t          mshr_cam;
  wb_cam_t            wb_cam;
  logic [MSHRS-1:0]   mshr_freed;
  logic [WBS-1:0]     wb_freed;
  commit_t            commit;
  logic               ack_valid;
  wr_ack_t            ack;
  logic               data_ready;
  logic               init_done;
  err_evt_t [ERR_SOURCES-1:0] err_evt;
  flush_cmd_t         flush_sel;
  logic               flush_mark;
  logic [MSHRS-1:0]   mshr_marked;
  logic [WBS-1:0]     wb_busy;
  logic               pass_start;
  logic               maint_keeper;
  logic               flush_wait;
  logic               grant_flush;
  data_launch_t       launch;
  logic               read_ahead;

  assign init_done_o  = init_done;
  assign pass_start_o = pass_start;

  // The lookup is answered combinationally, so the valid qualifier is not needed here.
  // verilator lint_off PINCONNECTEMPTY
  slc_tagpipe #(
    .NUM_PORTS   (NUM_PORTS),
    .SLICE_BITS  (SLICE_BITS),
    .HAS_STAMP   (HAS_STAMP)
  ) u_tagpipe (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .slice_index_i     (slice_index_i),
    .req_valid_i       (req_valid),
    .req_ready_o       (req_ready),
    .req_i             (req),
    .req_fields_i      (req_fields),
    .install_valid_i   (install_valid),
    .install_ready_o   (install_ready),
    .install_i         (install),
    .rcw_valid_i       (rcw_valid),
    .rcw_ready_o       (rcw_ready),
    .rcw_i             (rcw),
    .maint_valid_i     (maint_valid),
    .maint_ready_o     (maint_ready),
    .maint_i           (maint),
    .maint_keeper_i    (maint_keeper),
    .flush_wait_i      (flush_wait),
    .grant_flush_o     (grant_flush),
    .flush_sel_i       (flush_sel),
    .pass_start_o      (pass_start),
    .lookup_line_o     (lookup_line),
    .lookup_set_o      (lookup_set),
    .lookup_valid_o    (),
    .mshr_cam_i        (mshr_cam),
    .wb_cam_i          (wb_cam),
    .mshr_freed_i      (mshr_freed),
    .wb_freed_i        (wb_freed),
    .commit_o          (commit),
    .ack_valid_o       (ack_valid),
    .ack_o             (ack),
    .tables_i          (tables_i),
    .occ_evt_o         (occ_evt_o),
    .err_evt_o         (err_evt[0]),
    .data_ready_i      (data_ready),
    .init_done_i       (init_done),
    .launch_o          (launch),
    .read_ahead_o      (read_ahead)
  );
  // verilator lint_on PINCONNECTEMPTY

  // MSHRS
  logic              merge_valid;
  logic              merge_ready;
  logic [MSHR_W-1:0] merge_mshr;
  logic              merge_beat;
  beat_t             merge_data;
  logic              inst_rd_valid;
  logic              inst_rd_ready;
  logic [MSHR_W-1:0] inst_rd_mshr;
  logic              inst_rd_beat;
  logic              inst_rd_data_valid;
  beat_t             inst_rd_data;
  logic              mshr_rsp_valid;
  logic              mshr_rsp_ready;
  rd_rsp_t           mshr_rsp;

  slc_mshr #(
    .NUM_PORTS  (NUM_PORTS),
    .SLICE_BITS (SLICE_BITS)
  ) u_mshr (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .lookup_line_i        (lookup_line),
    .lookup_set_i         (lookup_set),
    .cam_o                (mshr_cam),
    .commit_i             (commit),
    .install_valid_o      (install_valid),
    .install_ready_i      (install_ready),
    .install_o            (install),
    .freed_o              (mshr_freed),
    .merge_valid_i        (merge_valid),
    .merge_ready_o        (merge_ready),
    .merge_mshr_i         (merge_mshr),
    .merge_beat_i         (merge_beat),
    .merge_i              (merge_data),
    .inst_rd_valid_i      (inst_rd_valid),
    .inst_rd_ready_o      (inst_rd_ready),
    .inst_rd_mshr_i       (inst_rd_mshr),
    .inst_rd_beat_i       (inst_rd_beat),
    .inst_rd_data_valid_o (inst_rd_data_valid),
    .inst_rd_data_o       (inst_rd_data),
    .rsp_valid_o          (mshr_rsp_valid),
    .rsp_ready_i          (mshr_rsp_ready),
    .rsp_o                (mshr_rsp),
    .fill_req_valid_o     (fill_req_valid_o),
    .fill_req_ready_i     (fill_req_ready_i),
    .fill_req_o           (fill_req_o),
    .fill_valid_i         (fill_valid_i),
    .fill_i               (fill_i),
    .err_evt_o            (err_evt[2]),
    .flush_mark_i         (flush_mark),
    .flush_sel_i          (flush_sel),
    .mshr_marked_o        (mshr_marked)
  );

  // WRITE-BACKS
  logic            wr_valid;
  logic            wr_ready;
  logic [WB_W-1:0] wr_wb;
  logic            wr_beat;
  beat_t           wr_data;
  logic            wb_rsp_valid;
  logic            wb_rsp_ready;
  rd_rsp_t         wb_rsp;

  slc_wb #(
    .SLICE_BITS(SLICE_BITS)
  ) u_wb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lookup_line_i  (lookup_line),
    .cam_o          (wb_cam),
    .commit_i       (commit),
    .freed_o        (wb_freed),
    .wr_valid_i     (wr_valid),
    .wr_ready_o     (wr_ready),
    .wr_wb_i        (wr_wb),
    .wr_beat_i      (wr_beat),
    .wr_i           (wr_data),
    .rsp_valid_o    (wb_rsp_valid),
    .rsp_ready_i    (wb_rsp_ready),
    .rsp_o          (wb_rsp),
    .wb_valid_o     (wb_valid_o),
    .wb_ready_i     (wb_ready_i),
    .wb_o           (wb_o),
    .wb_ack_valid_i (wb_ack_valid_i),
    .wb_ack_i       (wb_ack_i),
    .err_evt_o      (err_evt[3]),
    .wb_busy_o      (wb_busy)
  );

  // DATA ARRAY
  logic [NUM_PORTS-1:0] data_credit;
  logic                 data_hold;
  logic                 data_rsp_valid;
  rd_rsp_t              data_rsp;

  // The idle flag serves the unit testbench.
  // verilator lint_off PINCONNECTEMPTY
  slc_data #(
    .NUM_PORTS (NUM_PORTS),
    .WDB_LINES (NUM_PORTS * WR_CREDITS)
  ) u_data (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .commit_i             (commit),
    .launch_i             (launch),
    .read_ahead_i         (read_ahead),
    .data_ready_o         (data_ready),
    .wdb_we_i             (wdb_we),
    .wdb_slot_i           (wdb_slot),
    .wdb_beat_i           (wdb_beat),
    .wdb_i                (wdb_data),
    .release_valid_o      (release_valid),
    .release_slot_o       (release_slot),
    .release_port_o       (release_port),
    .rsp_credit_i         (data_credit),
    .rsp_hold_i           (data_hold),
    .rsp_valid_o          (data_rsp_valid),
    .rsp_o                (data_rsp),
    .merge_valid_o        (merge_valid),
    .merge_ready_i        (merge_ready),
    .merge_mshr_o         (merge_mshr),
    .merge_beat_o         (merge_beat),
    .merge_o              (merge_data),
    .inst_rd_valid_o      (inst_rd_valid),
    .inst_rd_ready_i      (inst_rd_ready),
    .inst_rd_mshr_o       (inst_rd_mshr),
    .inst_rd_beat_o       (inst_rd_beat),
    .inst_rd_data_valid_i (inst_rd_data_valid),
    .inst_rd_data_i       (inst_rd_data),
    .wr_valid_o           (wr_valid),
    .wr_ready_i           (wr_ready),
    .wr_wb_o              (wr_wb),
    .wr_beat_o            (wr_beat),
    .wr_o                 (wr_data),
    .rcw_valid_o          (rcw_valid),
    .rcw_ready_i          (rcw_ready),
    .rcw_o                (rcw),
    .err_evt_o            (err_evt[1]),
    .idle_o               ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // GLUE
  slc_slice_glue #(
    .NUM_PORTS(NUM_PORTS)
  ) u_glue (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .rd_req_valid_i      (rd_req_valid_i),
    .rd_req_i            (rd_req_i),
    .rd_credit_o         (rd_credit_o),
    .wr_valid_i          (wr_valid_i),
    .wr_i                (wr_i),
    .wr_credit_o         (wr_credit_o),
    .rd_rsp_valid_o      (rd_rsp_valid_o),
    .rd_rsp_o            (rd_rsp_o),
    .rd_rsp_ready_i      (rd_rsp_ready_i),
    .wr_ack_valid_o      (wr_ack_valid_o),
    .wr_ack_o            (wr_ack_o),
    .wr_ack_ready_i      (wr_ack_ready_i),
    .req_valid_o         (req_valid),
    .req_ready_i         (req_ready),
    .req_o               (req),
    .req_fields_o        (req_fields),
    .maint_valid_o       (maint_valid),
    .maint_ready_i       (maint_ready),
    .maint_o             (maint),
    .init_done_o         (init_done),
    .maint_keeper_o      (maint_keeper),
    .commit_i            (commit),
    .ack_valid_i         (ack_valid),
    .ack_i               (ack),
    .wdb_we_o            (wdb_we),
    .wdb_slot_o          (wdb_slot),
    .wdb_beat_o          (wdb_beat),
    .wdb_o               (wdb_data),
    .release_valid_i     (release_valid),
    .release_slot_i      (release_slot),
    .release_port_i      (release_port),
    .data_credit_o       (data_credit),
    .data_rsp_valid_i    (data_rsp_valid),
    .data_rsp_i          (data_rsp),
    .data_hold_o         (data_hold),
    .mshr_rsp_valid_i    (mshr_rsp_valid),
    .mshr_rsp_ready_o    (mshr_rsp_ready),
    .mshr_rsp_i          (mshr_rsp),
    .wb_rsp_valid_i      (wb_rsp_valid),
    .wb_rsp_ready_o      (wb_rsp_ready),
    .wb_rsp_i            (wb_rsp),
    .flush_sel_o         (flush_sel),
    .flush_mark_o        (flush_mark),
    .mshr_marked_i       (mshr_marked),
    .wb_busy_i           (wb_busy),
    .flush_wait_o        (flush_wait),
    .flush_grant_i       (grant_flush),
    .err_evt_i           (err_evt),
    .err_evt_o           (err_evt_o),
    .err_lost_o          (err_lost_o),
    .flush_i             (flush_i),
    .flush_done_o        (flush_done_o),
    .walk_cfg_i          (walk_cfg_i),
    .walk_late_o         (walk_late_o)
  );

endmodule
