`timescale 1ns / 10ps

module tb_gate_reset;
  import slc_pkg::*;

  parameter int unsigned NUM_PORTS = 2;
  parameter int unsigned SLICE_BITS = 1;
  parameter bit HAS_STAMP = 1'b0;
  parameter int RESET_CYCLES = 5;
  parameter int INIT_LIMIT = 3000;  // cycles from release to init_done_o
  parameter int RUN_AFTER_INIT = 4200;  // into the second walker pass

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // IDLE INPUTS
  // The partition tables hold the values slc_part leaves after reset. The
  // named pattern of PART_ENTRY_RESET is not used, because Icarus cannot read it.
  localparam part_entry_t EntryReset = {{WAYS{1'b1}}, 1'b0, 5'd12};

  part_tables_t                   tables;
  logic         [SLICE_W-1:0]     slice_index = '0;
  logic                           rd_req_valid = 1'b0;
  rd_req_t                        rd_req = '0;
  logic                           wr_valid = 1'b0;
  wr_beat_t                       wr_beat = '0;
  logic         [NUM_PORTS-1:0]   rd_rsp_ready = '1;
  logic         [NUM_PORTS-1:0]   wr_ack_ready = '1;
  logic                           fill_req_ready = 1'b1;
  logic                           fill_valid = 1'b0;
  fill_beat_t                     fill_beat = '0;
  logic                           wb_ready = 1'b1;
  logic                           wb_ack_valid = 1'b0;
  wb_ack_t                        wb_ack = '0;
  flush_cmd_t                     flush = '0;
  walk_cfg_t                      walk_cfg = '0;

  assign tables = {
    {PARTS{EntryReset}}, {(PARTS * EPOCH_W) {1'b0}}, {PARTS{1'b0}}, {TBL_VER_W{1'b0}}
  };

  // OUTPUTS
  logic         [NUM_PORTS-1:0]   rd_credit;
  logic         [NUM_PORTS-1:0]   wr_credit;
  logic         [NUM_PORTS-1:0]   rd_rsp_valid;
  rd_rsp_t      [NUM_PORTS-1:0]   rd_rsp;
  logic         [NUM_PORTS-1:0]   wr_ack_valid;
  wr_ack_t      [NUM_PORTS-1:0]   wr_ack;
  logic                           fill_req_valid;
  fill_req_t                      fill_req;
  logic                           wb_valid;
  wb_beat_t                       wb_beat;
  occ_evt_t                       occ_evt;
  err_evt_t                       err_evt;
  logic                           flush_done;
  logic                           walk_late;
  logic                           pass_start;
  logic [ERR_LOST_W-1:0]          err_lost;
  logic                           init_done;

  slc_slice_netlist #(
    .NUM_PORTS (NUM_PORTS),
    .SLICE_BITS(SLICE_BITS),
    .HAS_STAMP (HAS_STAMP)
  ) u_slice (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .slice_index_i   (slice_index),
    .rd_req_valid_i  (rd_req_valid),
    .rd_req_i        (rd_req),
    .rd_credit_o     (rd_credit),
    .wr_valid_i      (wr_valid),
    .wr_i            (wr_beat),
    .wr_credit_o     (wr_credit),
    .rd_rsp_valid_o  (rd_rsp_valid),
    .rd_rsp_o        (rd_rsp),
    .rd_rsp_ready_i  (rd_rsp_ready),
    .wr_ack_valid_o  (wr_ack_valid),
    .wr_ack_o        (wr_ack),
    .wr_ack_ready_i  (wr_ack_ready),
    .fill_req_valid_o(fill_req_valid),
    .fill_req_ready_i(fill_req_ready),
    .fill_req_o      (fill_req),
    .fill_valid_i    (fill_valid),
    .fill_i          (fill_beat),
    .wb_valid_o      (wb_valid),
    .wb_ready_i      (wb_ready),
    .wb_o            (wb_beat),
    .wb_ack_valid_i  (wb_ack_valid),
    .wb_ack_i        (wb_ack),
    .tables_i        (tables),
    .occ_evt_o       (occ_evt),
    .err_evt_o       (err_evt),
    .flush_i         (flush),
    .flush_done_o    (flush_done),
    .walk_cfg_i      (walk_cfg),
    .walk_late_o     (walk_late),
    .pass_start_o    (pass_start),
    .err_lost_o      (err_lost),
    .init_done_o     (init_done)
  );

  // CONTROL OUTPUTS
  function automatic string unknown_bits(input string name, input logic [7:0] value);
    if (^value === 1'bx) return $sformatf(" %s=%0b", name, value);
    return "";
  endfunction

  function automatic string unknown_controls();
    string list;
    list = {unknown_bits("rd_credit_o", rd_credit), unknown_bits("wr_credit_o", wr_credit),
            unknown_bits("rd_rsp_valid_o", rd_rsp_valid), unknown_bits("wr_ack_valid_o", wr_ack_valid),
            unknown_bits("fill_req_valid_o", fill_req_valid), unknown_bits("wb_valid_o", wb_valid)};
    list = {list, unknown_bits("occ_evt_o.install", occ_evt.install),
            unknown_bits("occ_evt_o.remove", occ_evt.remove), unknown_bits("occ_evt_o.rd_hit", occ_evt.rd_hit),
            unknown_bits("occ_evt_o.rd_miss", occ_evt.rd_miss), unknown_bits("occ_evt_o.inexact", occ_evt.inexact),
            unknown_bits("err_evt_o.valid", err_evt.valid)};
    list = {list, unknown_bits("flush_done_o", flush_done), unknown_bits("walk_late_o", walk_late),
            unknown_bits("pass_start_o", pass_start), unknown_bits("err_lost_o", err_lost),
            unknown_bits("init_done_o", init_done)};
    return list;
  endfunction

  // Outputs that must stay low while nothing is requested
  function automatic string busy_controls();
    string list;
    list = "";
    if (rd_credit !== '0) list = {list, $sformatf(" rd_credit_o=%0b", rd_credit)};
    if (wr_credit !== '0) list = {list, $sformatf(" wr_credit_o=%0b", wr_credit)};
    if (rd_rsp_valid !== '0) list = {list, $sformatf(" rd_rsp_valid_o=%0b", rd_rsp_valid)};
    if (wr_ack_valid !== '0) list = {list, $sformatf(" wr_ack_valid_o=%0b", wr_ack_valid)};
    if (fill_req_valid !== 1'b0) list = {list, $sformatf(" fill_req_valid_o=%b", fill_req_valid)};
    if (wb_valid !== 1'b0) list = {list, $sformatf(" wb_valid_o=%b", wb_valid)};
    if (err_evt.valid !== 1'b0) list = {list, $sformatf(" err_evt_o.valid=%b", err_evt.valid)};
    if (err_lost !== '0) list = {list, $sformatf(" err_lost_o=%b", err_lost)};
    if (flush_done !== 1'b0) list = {list, $sformatf(" flush_done_o=%b", flush_done)};
    return list;
  endfunction

  `include "tb_gate_checks.svh"

  int init_cycle = -1;
  int passes;

  always @(negedge clk) begin
    if (watching) begin
      watch_controls();
      if (pass_start === 1'b1) passes++;
      if (init_done === 1'b1 && init_cycle < 0) init_cycle = cycle;
    end
  end

  // SEQUENCE
  initial begin
    string problem;
    $display("reset_x: slice with NUM_PORTS %0d, SLICE_BITS %0d, HAS_STAMP %0d", NUM_PORTS,
             SLICE_BITS, HAS_STAMP);
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    wait_cycles(4);
    watching = 1'b1;
    check_point("release+4");
    wait_cycles(12);
    check_point("release+16");
    wait_cycles(48);
    check_point("release+64");
    wait_cycles(192);
    check_point("release+256");
    wait_cycles(256);
    check_point("release+512");

    while (init_done !== 1'b1 && cycle < INIT_LIMIT) @(negedge clk);
    problem = "";
    if (init_done !== 1'b1)
      problem = $sformatf("init_done_o=%b after %0d cycles", init_done, INIT_LIMIT);
    report("init_done", problem);
    if (init_done === 1'b1) begin
      check_point("init_done+0");
      wait_cycles(4);
      check_point("init_done+4");
      wait_cycles(60);
      check_point("init_done+64");
      wait_cycles(960);
      check_point("init_done+1024");
      wait_cycles(RUN_AFTER_INIT - 1024);
      check_point($sformatf("init_done+%0d", RUN_AFTER_INIT));
    end
    watching = 1'b0;

    report_watch();
    $display("reset_x: init_done_o at cycle %0d, %0d pass_start_o pulses", init_cycle, passes);
    report_result();
    $finish;
  end

endmodule
