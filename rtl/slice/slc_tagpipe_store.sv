// Set store of the tag pipeline: tag and PLRU arrays, tag SECDED, and the T3 and T4 sets.
module slc_tagpipe_store
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,

  // Port use of the next cycle, chosen by the pipe
  input  logic               tag_req_i,      // read or set write
  input  logic               tag_we_i,       // set write
  input  logic [SET_W-1:0]   tag_addr_i,
  input  logic               plru_re_i,
  input  logic [SET_W-1:0]   plru_raddr_i,
  output logic [SET_W-1:0]   tag_addr_o,     // address of this cycle's access

  // Set write data and PLRU write of the last commit, from the set write unit
  input  tag_word_set_t      tag_wdata_i,
  input  logic               plru_we_i,
  input  logic [SET_W-1:0]   plru_waddr_i,
  input  logic [PLRU_W-1:0]  plru_wdata_i,

  // T2 to T3
  input  logic               t2_move_i,
  // T3
  input  logic               t3_reads_i,     // T3 holds an op that read its set
  input  logic [WAYS-1:0]    t3_known_i,     // bad ways a walk step of the set already logged
  output logic               t3_fix_o,       // the set spends this cycle on a correction
  output tag_set_t           t3_entries_o,
  output logic [PLRU_W-1:0]  t3_plru_o,
  // T3 to T4
  input  logic               t3_move_i,
  output tag_word_set_t      t4_words_o,
  output tag_err_t           t4_err_o,
  output logic [WAYS-1:0]    t4_bad_o        // ways the op in T4 corrected
);

  `include "slc_assert.svh"

  // PORTS
  // The address and enable of both arrays come straight from flops, because they load
  // the pins of every tag macro. The PLRU macros get their own read address flop, which
  // keeps their row enable decode off the tag macros' address net.
  //
  // The tag array is built from four rows of 256 sets, one wrapper each, so that the choice
  // of the row read is merged into the T3 load below. A single 1024-set wrapper would put its
  // own 4:1 multiplexer of all 576 bits in front of that load.
  localparam int unsigned Rows = 4;
  localparam int unsigned RowSets = SETS / Rows;
  localparam int unsigned RowW = $clog2(Rows);

  logic [Rows-1:0]     row_req_q;      // row accessed in this cycle
  logic [Rows-1:0]     row_read_q;     // row whose outputs carry a set in this cycle
  logic                tag_req_q;
  logic                tag_we_q;
  logic [SET_W-1:0]    tag_addr_q;
  logic                plru_re_q;
  logic [SET_W-1:0]    plru_raddr_q;
  tag_word_set_t [Rows-1:0] row_rdata;
  logic [PLRU_W-1:0]   plru_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_req_q    <= '0;
      row_read_q   <= '0;
      tag_req_q    <= 1'b0;
      tag_we_q     <= 1'b0;
      tag_addr_q   <= '0;
      plru_re_q    <= 1'b0;
      plru_raddr_q <= '0;
    end else begin
      for (int unsigned row = 0; row < Rows; row++) begin
        row_req_q[row] <= tag_req_i && (tag_addr_i[SET_W-1-:RowW] == RowW'(row));
      end
      row_read_q   <= tag_we_q ? '0 : row_req_q;
      tag_req_q    <= tag_req_i;
      tag_we_q     <= tag_we_i;
      tag_addr_q   <= tag_addr_i;
      plru_re_q    <= plru_re_i;
      plru_raddr_q <= plru_raddr_i;
    end
  end

  assign tag_addr_o = tag_addr_q;

  for (genvar row = 0; row < Rows; row++) begin : g_row
    slc_ram_sp #(
      .WIDTH ($bits(tag_word_set_t)),
      .DEPTH (RowSets)
    ) u_ram (
      .clk_i   (clk_i),
      .req_i   (row_req_q[row]),
      .we_i    (tag_we_q),
      .addr_i  (tag_addr_q[SET_W-RowW-1:0]),
      .wdata_i (tag_wdata_i),
      .rdata_o (row_rdata[row])
    );
  end

  slc_ram_1r1w #(
    .WIDTH (PLRU_W),
    .DEPTH (SETS)
  ) u_plru_ram (
    .clk_i   (clk_i),
    .we_i    (plru_we_i),
    .waddr_i (plru_waddr_i),
    .wdata_i (plru_wdata_i),
    .re_i    (plru_re_q),
    .raddr_i (plru_raddr_q),
    .rdata_o (plru_rdata)
  );

  // T2 TO T3
  // T2 works straight from the RAM outputs and takes the set into T3 as read. The row that
  // was read is selected with a one-hot AND-OR, which the T3 load absorbs.
  tag_word_set_t t2_words;

  always_comb begin
    t2_words = '0;
    for (int unsigned row = 0; row < Rows; row++) begin
      t2_words |= row_rdata[row] & {$bits(tag_word_set_t) {row_read_q[row]}};
    end
  end

  // T3 CHECK AND CORRECTION
  // The 16 syndromes are formed from the T3 register, so they always belong to the op in T3
  // and a way's syndrome is zero once that way has been corrected. While any syndrome is not
  // zero, the op stays in T3 and one shared corrector repairs the lowest bad way per cycle:
  // a single-bit error is flipped back, any other error leaves the way invalid with check
  // bits that match. A set with k bad ways thus spends k extra cycles in T3.
  tag_word_set_t                     t3_words_q;
  logic [PLRU_W-1:0]                 t3_plru_q;
  tag_err_t                          t3_err_q;
  logic [WAYS-1:0][TAG_CHECK_W-1:0]  t3_syndrome;
  logic [WAYS-1:0]                   t3_bad;
  logic [WAYS-1:0]                   fix_select;   // lowest bad way, one-hot
  logic [WAY_W-1:0]                  fix_way;
  tag_word_t                         fix_word;
  logic [TAG_CHECK_W-1:0]            fix_syndrome;
  logic                              fix_ue;
  tag_word_t                         fixed_word;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      t3_syndrome[way] = slc_ecc_pkg::tag_check(t3_words_q[way].entry) ^ t3_words_q[way].check;
      t3_bad[way]      = t3_syndrome[way] != '0;
    end
  end

  assign fix_select = t3_bad & ~(t3_bad - 1'b1);
  assign t3_fix_o   = t3_reads_i && (t3_bad != '0);

  always_comb begin
    fix_way      = '0;
    fix_word     = '0;
    fix_syndrome = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (fix_select[way]) begin
        fix_way |= WAY_W'(way);
        fix_word |= t3_words_q[way];
        fix_syndrome |= t3_syndrome[way];
      end
    end
    fix_ue     = uncorrectable(fix_syndrome);
    fixed_word = corrected_word(fix_word, fix_syndrome);
    // An uncorrectable entry is dropped, because its fields can't be trusted.
    if (fix_ue) fixed_word = invalid_word(fixed_word);
  end

  // The error report names the lowest uncorrectable way, else the lowest corrected way.
  // Ways are repaired from the lowest up, so the first of each kind is the one reported.
  // A way that a walk step of the set corrected and logged after this op read it is
  // repaired again here but not reported.
  logic [WAYS-1:0] t3_bad_q;   // ways corrected in T3
  logic            fix_logs;

  assign fix_logs = (fix_select & t3_known_i) == '0;

  always_ff @(posedge clk_i) begin
    if (t2_move_i) begin
      t3_words_q <= t2_words;
      t3_plru_q  <= plru_rdata;
      t3_err_q   <= '0;
      t3_bad_q   <= '0;
    end else if (t3_fix_o) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (fix_select[way]) t3_words_q[way] <= fixed_word;
      end
      t3_bad_q <= t3_bad_q | fix_select;
      if (fix_logs) begin
        if (fix_ue) t3_err_q.ue <= 1'b1;
        else t3_err_q.ce <= 1'b1;
        if ((fix_ue && !t3_err_q.ue) || (!t3_err_q.ue && !t3_err_q.ce)) begin
          t3_err_q.way      <= fix_way;
          t3_err_q.syndrome <= fix_syndrome;
        end
      end
    end
  end

  assign t3_plru_o = t3_plru_q;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) t3_entries_o[way] = t3_words_q[way].entry;
  end

  // T4
  tag_word_set_t   t4_words_q;
  tag_err_t        t4_err_q;
  logic [WAYS-1:0] t4_bad_q;

  always_ff @(posedge clk_i) begin
    if (t3_move_i) begin
      t4_words_q <= t3_words_q;
      t4_err_q   <= t3_err_q;
      t4_bad_q   <= t3_bad_q;
    end
  end

  assign t4_words_o = t4_words_q;
  assign t4_err_o   = t4_err_q;
  assign t4_bad_o   = t4_bad_q;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(no_read_during_set_write_a, tag_we_q |-> !plru_re_q)
  `SLC_ASSERT(plru_write_not_read_a, plru_we_i && plru_re_q |-> plru_raddr_q != plru_waddr_i)
  `SLC_ASSERT(set_write_address_a, tag_we_q |-> tag_req_q)
  `SLC_ASSERT(no_move_while_fixing_a, t3_fix_o |-> !t3_move_i)
  `SLC_ASSERT(one_row_read_a, $onehot0(row_read_q))
  `SLC_ASSERT(no_fix_on_move_a, t3_fix_o |-> !t2_move_i)
  `SLC_COVER(known_error_not_logged_c, t3_fix_o && !fix_logs)
  // verilog_format: on

endmodule
