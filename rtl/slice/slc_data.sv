// Data unit of one slice: op sequencer, write data buffer, S1 outputs and the four banks.
module slc_data
  import slc_pkg::*;
  import slc_data_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4,
  parameter int unsigned OPQ_DEPTH = 4,
  parameter int unsigned WDB_LINES = WDB_SLOTS
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic [(1 << DATA_BANK_W)-1:0] rst_group_ni,  // one reset leaf per bank group

  // COMMITS
  input  commit_t                commit_i,
  input  data_launch_t           launch_i,
  output logic                   data_ready_o,

  // WRITE DATA BUFFER
  input  logic                   wdb_we_i,
  input  logic [WDB_W-1:0]       wdb_slot_i,
  input  logic                   wdb_beat_i,
  input  beat_t                  wdb_i,
  output logic                   release_valid_o,
  output logic [WDB_W-1:0]       release_slot_o,
  output logic [PORT_W-1:0]      release_port_o,

  // HIT RESPONSES
  input  logic [NUM_PORTS-1:0]   rsp_room_i,
  output logic                   rsp_reserve_o,
  output logic [PORT_W-1:0]      rsp_reserve_port_o,
  input  logic                   rsp_hold_i,
  output logic                   rsp_valid_o,
  output rd_rsp_t                rsp_o,

  // MSHR LINE BUFFERS
  output logic                   merge_valid_o,
  input  logic                   merge_ready_i,
  output logic [MSHR_W-1:0]      merge_mshr_o,
  output logic                   merge_beat_o,
  output beat_t                  merge_o,
  output logic                   inst_rd_valid_o,
  input  logic                   inst_rd_ready_i,
  output logic [MSHR_W-1:0]      inst_rd_mshr_o,
  output logic                   inst_rd_beat_o,
  input  logic                   inst_rd_data_valid_i,
  input  beat_t                  inst_rd_data_i,

  // WRITE-BACK BUFFERS
  output logic                   wr_valid_o,
  input  logic                   wr_ready_i,
  output logic [WB_W-1:0]        wr_wb_o,
  output logic                   wr_beat_o,
  output beat_t                  wr_o,

  // ERRORS
  output logic                   rcw_valid_o,
  input  logic                   rcw_ready_i,
  output rcw_req_t               rcw_o,
  output err_evt_t               err_evt_o,
  output logic                   idle_o
);

  `include "slc_assert.svh"

  localparam int unsigned WdbEntries = WDB_LINES * BEATS;
  localparam int unsigned WdbAddrW = $clog2(WdbEntries);

  // SEQUENCER
  logic                   alloc;
  logic                   alloc_victim;
  logic [DATA_TAG_W-1:0]  alloc_tag;
  logic                   free_s0;
  logic [DATA_TAG_W-1:0]  free_s0_tag;
  logic                   inst_write;
  logic [DATA_BANK_W-1:0] inst_bank;
  logic [DATA_ROW_W-1:0]  inst_row;
  logic                   bank_read;
  logic [DATA_BANK_W-1:0] read_bank;
  logic [DATA_ROW_W-1:0]  read_row;
  logic                   freeze;
  logic                   wdb_re;
  logic [WDB_W-1:0]       wdb_rslot;
  logic                   wdb_rbeat;
  logic                   info_re;
  logic [DATA_TAG_W-1:0]  info_rtag;
  logic                   s1_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The read flag of the beat is the sequencer's business.
  stage_t                 s1_stage;
  // verilator lint_on UNUSEDSIGNAL
  logic                   seq_busy;

  logic                      m_valid;
  logic [DATA_BANK_W-1:0]    m_bank;
  logic [BEAT_W-1:0]         copy_data;
  logic [WORDS_PER_BEAT-1:0] copy_poison;
  logic                      write_valid;
  logic [DATA_BANK_W-1:0]    write_bank;
  logic [DATA_ROW_W-1:0]     write_row;
  logic [BEAT_W-1:0]         write_data;
  logic [WORDS_PER_BEAT-1:0] write_poison;
  logic                      s1_copied;  // victim word held in the merge stage

  assign inst_write = inst_rd_data_valid_i;

  slc_data_seq #(
    .NUM_PORTS (NUM_PORTS),
    .OPQ_DEPTH (OPQ_DEPTH),
    .WDB_LINES (WDB_LINES)
  ) u_seq (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .commit_i             (commit_i),
    .launch_i             (launch_i),
    .data_ready_o         (data_ready_o),
    .alloc_o              (alloc),
    .alloc_victim_o       (alloc_victim),
    .alloc_tag_i          (alloc_tag),
    .free_o               (free_s0),
    .free_tag_o           (free_s0_tag),
    .wdb_we_i             (wdb_we_i),
    .wdb_slot_i           (wdb_slot_i),
    .wdb_beat_i           (wdb_beat_i),
    .wdb_full_i           (&wdb_i.strb),
    .rsp_room_i           (rsp_room_i),
    .rsp_reserve_o        (rsp_reserve_o),
    .rsp_reserve_port_o   (rsp_reserve_port_o),
    .rsp_hold_i           (rsp_hold_i),
    .inst_rd_valid_o      (inst_rd_valid_o),
    .inst_rd_ready_i      (inst_rd_ready_i),
    .inst_rd_mshr_o       (inst_rd_mshr_o),
    .inst_rd_beat_o       (inst_rd_beat_o),
    .inst_rd_data_valid_i (inst_rd_data_valid_i),
    .inst_bank_o          (inst_bank),
    .inst_row_o           (inst_row),
    .read_o               (bank_read),
    .read_bank_o          (read_bank),
    .read_row_o           (read_row),
    .m_valid_i            (m_valid),
    .m_bank_i             (m_bank),
    .write_valid_i        (write_valid),
    .write_bank_i         (write_bank),
    .freeze_i             (freeze),
    .wdb_re_o             (wdb_re),
    .wdb_rslot_o          (wdb_rslot),
    .wdb_rbeat_o          (wdb_rbeat),
    .info_re_o            (info_re),
    .info_rtag_o          (info_rtag),
    .s1_valid_o           (s1_valid),
    .s1_o                 (s1_stage),
    .busy_o               (seq_busy)
  );

  // WRITE DATA BUFFER
  beat_t wdb_rdata;

  slc_ram_1r1w #(
    .WIDTH ($bits(beat_t)),
    .DEPTH (WdbEntries)
  ) u_wdb (
    .clk_i   (clk_i),
    .we_i    (wdb_we_i),
    .waddr_i (WdbAddrW'({wdb_slot_i, wdb_beat_i})),
    .wdata_i (wdb_i),
    .re_i    (wdb_re),
    .raddr_i (WdbAddrW'({wdb_rslot, wdb_rbeat})),
    .rdata_o (wdb_rdata)
  );

  // OP FIELDS FOR S1
  // Read in D like the write data buffer, so the fields are good in every S1 cycle, and a
  // launched op's fields, written as its beat passes A, are found in time. An op
  // holds its entry until its last beat leaves S1, or until it is done when it has no
  // beat left to issue (an install).
  op_info_t incoming_info;
  op_info_t s1_info;
  logic     s1_fire;

  assign incoming_info.excl    = commit_i.excl;
  assign incoming_info.scrub   = commit_i.scrub && (commit_i.outcome == OUT_WALK);
  assign incoming_info.rb_slot = commit_i.rb_slot;
  assign incoming_info.wb      = commit_i.wb;
  assign incoming_info.line    = alloc_victim ? commit_i.victim_line : commit_i.line;

  slc_data_info #(
    .T    (op_info_t),
    .TagW (DATA_TAG_W)
  ) u_info (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_i       (alloc),
    .alloc_data_i  (incoming_info),
    .alloc_tag_o   (alloc_tag),
    .free_s0_i     (free_s0),
    .free_s0_tag_i (free_s0_tag),
    .free_s1_i     (s1_fire && s1_stage.op_last),
    .free_s1_tag_i (s1_stage.tag),
    .read_i        (info_re),
    .read_tag_i    (info_rtag),
    .read_data_o   (s1_info)
  );

  // STAGE 1 OUTPUTS
  logic                                        s1_reads_bank;
  logic                                        s1_fresh;
  logic [BEAT_W-1:0]                           read_data;
  logic [WORDS_PER_BEAT-1:0][DATA_CHECK_W-1:0] read_syndrome;
  logic [WORDS_PER_BEAT-1:0]                   read_ce;
  logic [WORDS_PER_BEAT-1:0]                   read_ue;
  logic [WORDS_PER_BEAT-1:0]                   read_poison;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o <= 1'b0;
      release_slot_o  <= '0;
      release_port_o  <= '0;
    end else begin
      release_valid_o <= s1_fire && s1_stage.frees_line;
      release_slot_o  <= s1_stage.wdb_slot;
      release_port_o  <= s1_stage.port;
    end
  end

  assign s1_reads_bank = s1_stage.uop inside {UOP_READ, UOP_VICTIM, UOP_RMW, UOP_RCW};
  assign s1_fresh      = s1_valid && !s1_copied;

  assign wr_valid_o    = s1_valid && (s1_stage.uop inside {UOP_VICTIM, UOP_AROUND});
  assign merge_valid_o = s1_valid && (s1_stage.uop == UOP_MERGE);
  assign freeze        = (wr_valid_o && !wr_ready_i) || (merge_valid_o && !merge_ready_i);
  assign s1_fire       = s1_valid && !freeze;

  always_comb begin
    rsp_valid_o  = s1_valid && (s1_stage.uop == UOP_READ);
    rsp_o.port   = s1_stage.port;
    rsp_o.slot   = s1_info.rb_slot;
    rsp_o.beat   = s1_stage.beat;
    rsp_o.last   = s1_stage.last;
    rsp_o.data   = read_data;
    rsp_o.poison = read_poison;
    if (|read_poison) begin
      rsp_o.resp = RESP_SLVERR;
    end else if (s1_info.excl) begin
      rsp_o.resp = RESP_EXOKAY;
    end else begin
      rsp_o.resp = RESP_OKAY;
    end
  end

  always_comb begin
    wr_wb_o   = s1_info.wb;
    wr_beat_o = s1_stage.beat;
    wr_o      = wdb_rdata;
    if (s1_stage.uop == UOP_VICTIM) begin
      wr_o.data   = s1_copied ? copy_data : read_data;
      wr_o.strb   = '1;
      wr_o.poison = s1_copied ? copy_poison : read_poison;
    end else if (s1_stage.blank) begin
      wr_o = '0;
    end
  end

  assign merge_mshr_o = s1_stage.mshr;
  assign merge_beat_o = s1_stage.beat;
  assign merge_o      = wdb_rdata;

  // MERGE AND WRITE STAGES
  slc_data_write u_write (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fire_i         (s1_fire),
    .hold_i         (freeze),
    .victim_i       (s1_stage.uop == UOP_VICTIM),
    .full_write_i   (s1_stage.uop == UOP_WRITE),
    .rmw_i          (s1_stage.uop == UOP_RMW),
    .rewrite_i      (s1_stage.uop == UOP_RCW),
    .scrub_i        (s1_info.scrub),
    .bank_i         (s1_stage.set[DATA_BANK_W-1:0]),
    .row_i          ({s1_stage.set[SET_W-1:DATA_BANK_W], s1_stage.way, s1_stage.beat}),
    .wdb_i          (wdb_rdata),
    .read_data_i    (read_data),
    .read_poison_i  (read_poison),
    .read_ce_i      (read_ce),
    .read_ue_i      (read_ue),
    .inst_write_i   (inst_write),
    .inst_bank_i    (inst_bank),
    .inst_row_i     (inst_row),
    .inst_data_i    (inst_rd_data_i),
    .merge_valid_o  (m_valid),
    .merge_bank_o   (m_bank),
    .copy_data_o    (copy_data),
    .copy_poison_o  (copy_poison),
    .write_valid_o  (write_valid),
    .write_bank_o   (write_bank),
    .write_row_o    (write_row),
    .write_data_o   (write_data),
    .write_poison_o (write_poison),
    .copied_o       (s1_copied)
  );

  // BANKS
  slc_data_array u_array (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rst_group_ni   (rst_group_ni),
    .read_i         (bank_read),
    .read_bank_i    (read_bank),
    .read_row_i     (read_row),
    .hold_i         (freeze),
    .write_i        (write_valid),
    .write_bank_i   (write_bank),
    .write_row_i    (write_row),
    .write_data_i   (write_data),
    .write_poison_i (write_poison),
    .data_o         (read_data),
    .syndrome_o     (read_syndrome),
    .ce_o           (read_ce),
    .ue_o           (read_ue),
    .poison_o       (read_poison)
  );

  // ERROR EVENTS
  slc_data_err u_err (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .fresh_i      (s1_fresh),
    .fire_i       (s1_fire),
    .reads_bank_i (s1_reads_bank),
    .hit_read_i   (s1_stage.uop == UOP_READ),
    .rewrite_i    (s1_stage.uop == UOP_RCW),
    .scrub_i      (s1_info.scrub),
    .set_i        (s1_stage.set),
    .way_i        (s1_stage.way),
    .line_i       (s1_info.line),
    .syndrome_i   (read_syndrome),
    .ce_i         (read_ce),
    .ue_i         (read_ue),
    .rcw_valid_o  (rcw_valid_o),
    .rcw_ready_i  (rcw_ready_i),
    .rcw_o        (rcw_o),
    .err_evt_o    (err_evt_o)
  );

  assign idle_o = !seq_busy && !s1_valid && !m_valid && !write_valid;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(read_never_frozen_a, rsp_valid_o |-> !freeze)
  `SLC_ASSERT(wr_stable_a, wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(wr_o))
  `SLC_ASSERT(merge_stable_a, merge_valid_o && !merge_ready_i |=> merge_valid_o && $stable(merge_o))
  // verilog_format: on

endmodule
