// Proof harness of slc_mshr at a small size with free inputs.
module slc_mshr_proof
  import slc_pkg::*;
#(
  parameter int unsigned ENTRIES = 2,
  parameter int unsigned TARGETS = 2
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  line_addr_t        lookup_line_i,
  input  logic [SET_W-1:0]  lookup_set_i,
  input  commit_t           commit_i,
  input  logic              install_ready_i,
  input  logic              merge_valid_i,
  input  logic [MSHR_W-1:0] merge_mshr_i,
  input  logic              merge_beat_i,
  input  beat_t             merge_i,
  input  logic              inst_rd_valid_i,
  input  logic [MSHR_W-1:0] inst_rd_mshr_i,
  input  logic              inst_rd_beat_i,
  input  logic              rsp_ready_i,
  input  logic              fill_req_ready_i,
  input  logic              fill_valid_i,
  input  fill_beat_t        fill_i,
  input  logic              flush_mark_i,
  input  flush_cmd_t        flush_sel_i
);

  // RESET
  // Reset is asserted in the first cycle and stays released afterwards.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // MSHR
  mshr_cam_t          cam;
  logic               install_valid;
  install_req_t       install;
  logic [ENTRIES-1:0] freed;
  logic               merge_ready;
  logic               inst_rd_ready;
  logic               inst_rd_data_valid;
  beat_t              inst_rd_data;
  logic               rsp_valid;
  rd_rsp_t            rsp;
  logic               fill_req_valid;
  fill_req_t          fill_req;
  err_evt_t           err_evt;
  logic [ENTRIES-1:0] marked;

  slc_mshr #(
    .NUM_PORTS (4),
    .SLICE_BITS(0),
    .ENTRIES   (ENTRIES),
    .TARGETS   (TARGETS)
  ) u_mshr (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .lookup_line_i       (lookup_line_i),
    .lookup_set_i        (lookup_set_i),
    .cam_o               (cam),
    .commit_i            (commit_i),
    .install_valid_o     (install_valid),
    .install_ready_i     (install_ready_i),
    .install_o           (install),
    .freed_o             (freed),
    .merge_valid_i       (merge_valid_i),
    .merge_ready_o       (merge_ready),
    .merge_mshr_i        (merge_mshr_i),
    .merge_beat_i        (merge_beat_i),
    .merge_i             (merge_i),
    .inst_rd_valid_i     (inst_rd_valid_i),
    .inst_rd_ready_o     (inst_rd_ready),
    .inst_rd_mshr_i      (inst_rd_mshr_i),
    .inst_rd_beat_i      (inst_rd_beat_i),
    .inst_rd_data_valid_o(inst_rd_data_valid),
    .inst_rd_data_o      (inst_rd_data),
    .rsp_valid_o         (rsp_valid),
    .rsp_ready_i         (rsp_ready_i),
    .rsp_o               (rsp),
    .fill_req_valid_o    (fill_req_valid),
    .fill_req_ready_i    (fill_req_ready_i),
    .fill_req_o          (fill_req),
    .fill_valid_i        (fill_valid_i),
    .fill_i              (fill_i),
    .err_evt_o           (err_evt),
    .flush_mark_i        (flush_mark_i),
    .flush_sel_i         (flush_sel_i),
    .mshr_marked_o       (marked)
  );

endmodule
