// Data unit of one slice: op sequencer, write data buffer, S1 outputs and the four banks.
module slc_data
  import slc_pkg::*;
  import slc_data_pkg::*;
#(
  parameter int unsigned NUM_PORTS   = 4,
  parameter int unsigned OPQ_DEPTH   = 4,
  parameter int unsigned WDB_LINES   = WDB_SLOTS,
  parameter int unsigned RSP_DEPTH   = 8,   // beats of a port response queue
  parameter int unsigned MERGE_SLOTS = 2    // merge landing entries
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,          // slice reset, before the unit's leaves

  // COMMITS
  input  commit_t                commit_i,
  input  data_launch_t           launch_i,
  input  logic                   read_ahead_i,    // a read was in T0 to T2 in the last cycle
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
  input  logic [NUM_PORTS-1:0]   rsp_credit_i,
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
  input  logic                   wr_ready_i,      // always high, checked only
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

  // RESET LEAF
  logic rst_n;

  slc_rst_stage u_rst_stage (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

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
  logic                   launch_enable;
  logic                   wdb_re;
  logic [WDB_W-1:0]       wdb_rslot;
  logic                   wdb_rbeat;
  logic                   info_re;
  logic [DATA_TAG_W-1:0]  info_rtag;
  logic                   s1_valid;
  logic                   s1_read;
  logic                   s1_wb;
  logic                   s1_merge;
  logic                   s1_victim;
  // verilator lint_off UNUSEDSIGNAL
  // The read flag of the beat is the sequencer's business.
  stage_t                 s1_stage;
  // verilator lint_on UNUSEDSIGNAL
  logic                   seq_busy;
  logic                   merge_pop;
  logic                   merge_idle;

  logic                      m_valid;
  logic [DATA_BANK_W-1:0]    m_bank;
  logic [DATA_ROW_W-1:0]     m_row;
  logic                      write_valid;
  logic [DATA_BANK_W-1:0]    write_bank;
  logic [DATA_ROW_W-1:0]     write_row;
  logic [BEAT_W-1:0]         write_data;
  logic [WORDS_PER_BEAT-1:0] write_poison;

  assign inst_write = inst_rd_data_valid_i;

  slc_data_seq #(
    .NUM_PORTS   (NUM_PORTS),
    .OPQ_DEPTH   (OPQ_DEPTH),
    .WDB_LINES   (WDB_LINES),
    .RSP_DEPTH   (RSP_DEPTH),
    .MERGE_SLOTS (MERGE_SLOTS)
  ) u_seq (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .commit_i             (commit_i),
    .launch_i             (launch_i),
    .read_ahead_i         (read_ahead_i),
    .launch_enable_o      (launch_enable),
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
    .rsp_credit_i         (rsp_credit_i),
    .rsp_hold_i           (rsp_hold_i),
    .merge_pop_i          (merge_pop),
    .merge_idle_i         (merge_idle),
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
    .m_row_i              (m_row),
    .w_valid_i            (write_valid),
    .w_bank_i             (write_bank),
    .w_row_i              (write_row),
    .wdb_re_o             (wdb_re),
    .wdb_rslot_o          (wdb_rslot),
    .wdb_rbeat_o          (wdb_rbeat),
    .info_re_o            (info_re),
    .info_rtag_o          (info_rtag),
    .s1_valid_o           (s1_valid),
    .s1_read_o            (s1_read),
    .s1_wb_o              (s1_wb),
    .s1_merge_o           (s1_merge),
    .s1_victim_o          (s1_victim),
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
  // Read in G and registered for S1, so that the outputs that carry them leave flops. A
  // launched op writes its entry while its beat is in A, a cycle before the read. An op
  // holds its entry until its last beat leaves S1, or until it is done when it has no
  // beat left to issue (an install).
  op_info_t incoming_info;
  op_info_t d_info;
  // verilator lint_off UNUSEDSIGNAL
  // The exclusive flag is taken in D, for the response code.
  op_info_t s1_info;
  // verilator lint_on UNUSEDSIGNAL

  assign incoming_info.excl    = commit_i.excl;
  assign incoming_info.rb_slot = commit_i.rb_slot;
  assign incoming_info.wb      = commit_i.wb;
  assign incoming_info.line    = alloc_victim ? commit_i.victim_line : commit_i.line;

  slc_data_info #(
    .T    (op_info_t),
    .TagW (DATA_TAG_W)
  ) u_info (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .alloc_i       (alloc),
    .alloc_data_i  (incoming_info),
    .alloc_tag_o   (alloc_tag),
    .free_s0_i     (free_s0),
    .free_s0_tag_i (free_s0_tag),
    .free_s1_i     (s1_valid && s1_stage.op_last),
    .free_s1_tag_i (s1_stage.tag),
    .read_i        (info_re),
    .read_tag_i    (info_rtag),
    .read_data_o   (d_info)
  );

  // The response code is decided in D beside the select register, so that rsp_o leaves
  // flops.
  logic [WORDS_PER_BEAT-1:0] d_poison;
  axi_resp_e                 s1_resp;

  always_ff @(posedge clk_i) begin
    s1_info <= d_info;
    s1_resp <= (|d_poison) ? RESP_SLVERR : (d_info.excl ? RESP_EXOKAY : RESP_OKAY);
  end

  // STAGE 1 OUTPUTS
  // Every output leaves the select register, the S1 flops or the write data buffer word,
  // with at most a select by a registered flag behind it.
  logic                                        s1_reads_bank;
  logic [BEAT_W-1:0]                           read_data;
  logic [WORDS_PER_BEAT-1:0][DATA_CHECK_W-1:0] read_syndrome;
  logic [WORDS_PER_BEAT-1:0]                   read_ce;
  logic [WORDS_PER_BEAT-1:0]                   read_ue;
  logic [WORDS_PER_BEAT-1:0]                   read_poison;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_o <= 1'b0;
      release_slot_o  <= '0;
      release_port_o  <= '0;
    end else begin
      release_valid_o <= s1_valid && s1_stage.frees_line;
      release_slot_o  <= s1_stage.wdb_slot;
      release_port_o  <= s1_stage.port;
    end
  end

  assign s1_reads_bank = s1_stage.uop inside {UOP_READ, UOP_VICTIM, UOP_RMW, UOP_RCW};

  assign rsp_valid_o   = s1_read;
  assign rsp_o.port    = s1_stage.port;
  assign rsp_o.slot    = s1_info.rb_slot;
  assign rsp_o.beat    = s1_stage.beat;
  assign rsp_o.last    = s1_stage.last;
  assign rsp_o.data    = read_data;
  assign rsp_o.poison  = read_poison;
  assign rsp_o.resp    = s1_resp;

  assign wr_valid_o = s1_wb;
  assign wr_wb_o    = s1_info.wb;
  assign wr_beat_o  = s1_stage.beat;

  always_comb begin
    wr_o = wdb_rdata;
    if (s1_victim) begin
      wr_o.data   = read_data;
      wr_o.strb   = '1;
      wr_o.poison = read_poison;
    end else if (s1_stage.blank) begin
      wr_o = '0;
    end
  end

  // MERGE LANDING
  // The MSHRs take merges only in cycles without a fill beat, so merge beats land here.
  // S0 issues a merge beat only with an entry reserved, and S1 never waits.
  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    logic              beat;
    beat_t             data;
  } merge_entry_t;

  merge_entry_t merge_push;
  merge_entry_t merge_head;
  logic         merge_room;
  logic [$clog2(MERGE_SLOTS+1)-1:0] merge_count;

  assign merge_push.mshr = s1_stage.mshr;
  assign merge_push.beat = s1_stage.beat;
  assign merge_push.data = wdb_rdata;

  slc_data_fifo #(
    .T     (merge_entry_t),
    .DEPTH (MERGE_SLOTS)
  ) u_merge (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .push_valid_i (s1_merge),
    .push_ready_o (merge_room),
    .push_data_i  (merge_push),
    .pop_valid_o  (merge_valid_o),
    .pop_ready_i  (merge_ready_i),
    .pop_data_o   (merge_head),
    .count_o      (merge_count)
  );

  assign merge_mshr_o = merge_head.mshr;
  assign merge_beat_o = merge_head.beat;
  assign merge_o      = merge_head.data;
  assign merge_pop    = (merge_count != '0) && merge_ready_i;
  assign merge_idle   = (merge_count == '0);

  // MERGE AND WRITE STAGES
  slc_data_write u_write (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .valid_i        (s1_valid),
    .full_write_i   (s1_stage.uop == UOP_WRITE),
    .rmw_i          (s1_stage.uop == UOP_RMW),
    .rewrite_i      (s1_stage.uop == UOP_RCW),
    .scrub_i        (s1_stage.scrub),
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
    .merge_row_o    (m_row),
    .write_valid_o  (write_valid),
    .write_bank_o   (write_bank),
    .write_row_o    (write_row),
    .write_data_o   (write_data),
    .write_poison_o (write_poison)
  );

  // BANKS
  slc_data_array u_array (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .rst_group_ni    (rst_ni),
    .read_i          (bank_read),
    .read_bank_i     (read_bank),
    .read_row_i      (read_row),
    .launch_enable_i (launch_enable),
    .launch_i        (launch_i),
    .write_i         (write_valid),
    .write_bank_i    (write_bank),
    .write_row_i     (write_row),
    .write_data_i    (write_data),
    .write_poison_i  (write_poison),
    .decode_poison_o (d_poison),
    .data_o          (read_data),
    .syndrome_o      (read_syndrome),
    .ce_o            (read_ce),
    .ue_o            (read_ue),
    .poison_o        (read_poison)
  );

  // ERROR EVENTS
  slc_data_err u_err (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .fresh_i      (s1_valid),
    .fire_i       (s1_valid),
    .reads_bank_i (s1_reads_bank),
    .hit_read_i   (s1_read),
    .rewrite_i    (s1_stage.uop == UOP_RCW),
    .scrub_i      (s1_stage.scrub),
    .quiet_i      (s1_stage.quiet),
    .quiet_ue_i   (s1_stage.quiet_ue),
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

  // IDLE
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !seq_busy && !s1_valid && !m_valid && !write_valid && merge_idle &&
                !inst_rd_data_valid_i;
    end
  end

  assign idle_o = idle_q;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(wr_always_taken_a, wr_valid_o |-> wr_ready_i)
  `SLC_ASSERT(merge_landing_room_a, s1_merge |-> merge_room)
  `SLC_ASSERT(merge_stable_a, merge_valid_o && !merge_ready_i |=> merge_valid_o && $stable(merge_o))
  `SLC_ASSERT(one_output_a, $onehot0({rsp_valid_o, wr_valid_o, s1_merge}))
  `SLC_COVER(merge_landing_full_c, 32'(merge_count) == MERGE_SLOTS)
  `SLC_COVER(merge_landing_waits_c, merge_valid_o && !merge_ready_i)
  // verilog_format: on

endmodule
