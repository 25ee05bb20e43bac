// Slice netlist with the RTL slice beside it, compared at every output.
module slc_slice
  import slc_pkg::*;
  import tb_pkg::*;
#(
  parameter int unsigned NUM_PORTS  = 4,
  parameter int unsigned SLICE_BITS = 3,
  parameter bit          HAS_STAMP  = 1'b1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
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
  output logic                          flush_done_o,
  input  walk_cfg_t                     walk_cfg_i,
  output logic                          walk_late_o,
  output logic                          pass_start_o,
  output logic    [ERR_LOST_W-1:0]      err_lost_o,
  output logic                          init_done_o
);

  // NETLIST
  slc_slice_netlist #(
    .NUM_PORTS (NUM_PORTS),
    .SLICE_BITS(SLICE_BITS),
    .HAS_STAMP (HAS_STAMP)
  ) u_netlist (
    .*
  );

  // RTL
  logic    [NUM_PORTS-1:0] rtl_rd_credit;
  logic    [NUM_PORTS-1:0] rtl_wr_credit;
  logic    [NUM_PORTS-1:0] rtl_rd_rsp_valid;
  rd_rsp_t [NUM_PORTS-1:0] rtl_rd_rsp;
  logic    [NUM_PORTS-1:0] rtl_wr_ack_valid;
  wr_ack_t [NUM_PORTS-1:0] rtl_wr_ack;
  logic                    rtl_fill_req_valid;
  fill_req_t               rtl_fill_req;
  logic                    rtl_wb_valid;
  wb_beat_t                rtl_wb;
  occ_evt_t                rtl_occ_evt;
  err_evt_t                rtl_err_evt;
  logic                    rtl_flush_done;
  logic                    rtl_walk_late;
  logic                    rtl_pass_start;
  logic    [ERR_LOST_W-1:0] rtl_err_lost;
  logic                    rtl_init_done;

  slc_slice_rtl #(
    .NUM_PORTS (NUM_PORTS),
    .SLICE_BITS(SLICE_BITS),
    .HAS_STAMP (HAS_STAMP)
  ) u_rtl (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .slice_index_i   (slice_index_i),
    .rd_req_valid_i  (rd_req_valid_i),
    .rd_req_i        (rd_req_i),
    .rd_credit_o     (rtl_rd_credit),
    .wr_valid_i      (wr_valid_i),
    .wr_i            (wr_i),
    .wr_credit_o     (rtl_wr_credit),
    .rd_rsp_valid_o  (rtl_rd_rsp_valid),
    .rd_rsp_o        (rtl_rd_rsp),
    .rd_rsp_ready_i  (rd_rsp_ready_i),
    .wr_ack_valid_o  (rtl_wr_ack_valid),
    .wr_ack_o        (rtl_wr_ack),
    .wr_ack_ready_i  (wr_ack_ready_i),
    .fill_req_valid_o(rtl_fill_req_valid),
    .fill_req_ready_i(fill_req_ready_i),
    .fill_req_o      (rtl_fill_req),
    .fill_valid_i    (fill_valid_i),
    .fill_i          (fill_i),
    .wb_valid_o      (rtl_wb_valid),
    .wb_ready_i      (wb_ready_i),
    .wb_o            (rtl_wb),
    .wb_ack_valid_i  (wb_ack_valid_i),
    .wb_ack_i        (wb_ack_i),
    .tables_i        (tables_i),
    .occ_evt_o       (rtl_occ_evt),
    .err_evt_o       (rtl_err_evt),
    .flush_i         (flush_i),
    .flush_done_o    (rtl_flush_done),
    .walk_cfg_i      (walk_cfg_i),
    .walk_late_o     (rtl_walk_late),
    .pass_start_o    (rtl_pass_start),
    .err_lost_o      (rtl_err_lost),
    .init_done_o     (rtl_init_done)
  );

  // COMPARE
  // Control outputs are compared in every cycle out of reset, and a payload
  // only beside its valid or event bit.
  int unsigned compared;
  int unsigned mismatches;

  function automatic void compare(string name, logic [511:0] gate, logic [511:0] rtl);
    compared++;
    if (gate === rtl) return;
    mismatches++;
    tb_error($sformatf("slice %0d %s: netlist %0h, RTL %0h", slice_index_i, name, gate, rtl));
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      compare("rd_credit_o", 512'(rd_credit_o), 512'(rtl_rd_credit));
      compare("wr_credit_o", 512'(wr_credit_o), 512'(rtl_wr_credit));
      compare("rd_rsp_valid_o", 512'(rd_rsp_valid_o), 512'(rtl_rd_rsp_valid));
      compare("wr_ack_valid_o", 512'(wr_ack_valid_o), 512'(rtl_wr_ack_valid));
      compare("fill_req_valid_o", 512'(fill_req_valid_o), 512'(rtl_fill_req_valid));
      compare("wb_valid_o", 512'(wb_valid_o), 512'(rtl_wb_valid));
      compare("occ_evt_o.install", 512'(occ_evt_o.install), 512'(rtl_occ_evt.install));
      compare("occ_evt_o.remove", 512'(occ_evt_o.remove), 512'(rtl_occ_evt.remove));
      compare("occ_evt_o.rd_hit", 512'(occ_evt_o.rd_hit), 512'(rtl_occ_evt.rd_hit));
      compare("occ_evt_o.rd_miss", 512'(occ_evt_o.rd_miss), 512'(rtl_occ_evt.rd_miss));
      compare("occ_evt_o.inexact", 512'(occ_evt_o.inexact), 512'(rtl_occ_evt.inexact));
      compare("err_evt_o.valid", 512'(err_evt_o.valid), 512'(rtl_err_evt.valid));
      compare("flush_done_o", 512'(flush_done_o), 512'(rtl_flush_done));
      compare("walk_late_o", 512'(walk_late_o), 512'(rtl_walk_late));
      compare("pass_start_o", 512'(pass_start_o), 512'(rtl_pass_start));
      compare("err_lost_o", 512'(err_lost_o), 512'(rtl_err_lost));
      compare("init_done_o", 512'(init_done_o), 512'(rtl_init_done));

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (rd_rsp_valid_o[port] && rtl_rd_rsp_valid[port]) begin
          compare($sformatf("rd_rsp_o[%0d]", port), 512'(rd_rsp_o[port]), 512'(rtl_rd_rsp[port]));
        end
        if (wr_ack_valid_o[port] && rtl_wr_ack_valid[port]) begin
          compare($sformatf("wr_ack_o[%0d]", port), 512'(wr_ack_o[port]), 512'(rtl_wr_ack[port]));
        end
      end
      if (fill_req_valid_o && rtl_fill_req_valid)
        compare("fill_req_o", 512'(fill_req_o), 512'(rtl_fill_req));
      if (wb_valid_o && rtl_wb_valid) compare("wb_o", 512'(wb_o), 512'(rtl_wb));
      if (occ_evt_o.install && rtl_occ_evt.install) begin
        compare("occ_evt_o.install_part", 512'(occ_evt_o.install_part),
                512'(rtl_occ_evt.install_part));
      end
      if (occ_evt_o.remove && rtl_occ_evt.remove) begin
        compare("occ_evt_o.remove_part", 512'(occ_evt_o.remove_part),
                512'(rtl_occ_evt.remove_part));
      end
      if (occ_evt_o.rd_hit && rtl_occ_evt.rd_hit) begin
        compare("occ_evt_o.rd_hit_part", 512'(occ_evt_o.rd_hit_part),
                512'(rtl_occ_evt.rd_hit_part));
      end
      if (occ_evt_o.rd_miss && rtl_occ_evt.rd_miss) begin
        compare("occ_evt_o.rd_miss_part", 512'(occ_evt_o.rd_miss_part),
                512'(rtl_occ_evt.rd_miss_part));
      end
      if (err_evt_o.valid && rtl_err_evt.valid)
        compare("err_evt_o", 512'(err_evt_o), 512'(rtl_err_evt));
    end
  end

  final begin
    $display("gate slice %0d: %0d of %0d output compares with the RTL slice differ", slice_index_i,
             mismatches, compared);
  end

endmodule
