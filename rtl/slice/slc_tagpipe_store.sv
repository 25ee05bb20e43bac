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
  input  logic               t2_reads_i,     // the moving op read its set
  // T3
  output logic               t3_fix_o,       // the set spends this cycle on its correction
  output tag_set_t           t3_entries_o,
  output logic [PLRU_W-1:0]  t3_plru_o,
  // T3 to T4
  input  logic               t3_move_i,
  output tag_word_set_t      t4_words_o,
  output tag_err_t           t4_err_o
);

  `include "slc_assert.svh"

  localparam int unsigned SetWordW = WAYS * TAG_ENTRY_W;

  // PORTS
  // The address and enable of both arrays come straight from flops, because they load
  // the pins of every tag macro. The PLRU macros get their own read address flop, which
  // keeps their row enable decode off the tag macros' address net.
  logic               tag_req_q;
  logic               tag_we_q;
  logic [SET_W-1:0]   tag_addr_q;
  logic               plru_re_q;
  logic [SET_W-1:0]   plru_raddr_q;
  logic [SetWordW-1:0] tag_rdata;
  logic [PLRU_W-1:0]  plru_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_req_q    <= 1'b0;
      tag_we_q     <= 1'b0;
      tag_addr_q   <= '0;
      plru_re_q    <= 1'b0;
      plru_raddr_q <= '0;
    end else begin
      tag_req_q    <= tag_req_i;
      tag_we_q     <= tag_we_i;
      tag_addr_q   <= tag_addr_i;
      plru_re_q    <= plru_re_i;
      plru_raddr_q <= plru_raddr_i;
    end
  end

  assign tag_addr_o = tag_addr_q;

  slc_ram_sp #(
    .WIDTH (SetWordW),
    .DEPTH (SETS)
  ) u_tag_ram (
    .clk_i   (clk_i),
    .req_i   (tag_req_q),
    .we_i    (tag_we_q),
    .addr_i  (tag_addr_q),
    .wdata_i (tag_wdata_i),
    .rdata_o (tag_rdata)
  );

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

  // T2 TAG CHECK
  // Only the syndromes are formed from the RAM outputs. A set with an error is corrected in
  // place at T3, in one extra cycle, so that no decoder sits on the RAM output path.
  tag_word_set_t                     t2_words;
  logic [WAYS-1:0][TAG_CHECK_W-1:0]  t2_syndrome;

  always_comb begin
    t2_words = tag_rdata;
    for (int unsigned way = 0; way < WAYS; way++) begin
      t2_syndrome[way] = slc_ecc_pkg::tag_check(t2_words[way].entry) ^ t2_words[way].check;
    end
  end

  // T3 CORRECTION
  tag_word_set_t                     t3_words_q;
  logic [WAYS-1:0][TAG_CHECK_W-1:0]  t3_syndrome_q;
  logic                              t3_fix_q;
  logic [PLRU_W-1:0]                 t3_plru_q;
  tag_err_t                          t3_err_q;
  tag_word_set_t                     t3_fixed;
  logic [WAYS-1:0]                   t3_ce;
  logic [WAYS-1:0]                   t3_ue;
  tag_err_t                          t3_err;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      t3_ue[way]    = uncorrectable(t3_syndrome_q[way]);
      t3_ce[way]    = (t3_syndrome_q[way] != '0) && !t3_ue[way];
      t3_fixed[way] = corrected_word(t3_words_q[way], t3_syndrome_q[way]);

      // An uncorrectable entry is dropped, because its fields can't be trusted.
      if (t3_ue[way]) t3_fixed[way] = invalid_word(t3_fixed[way]);
    end
  end

  always_comb begin
    logic [WAYS-1:0] report;
    t3_err    = '0;
    t3_err.ce = |t3_ce;
    t3_err.ue = |t3_ue;
    report    = (|t3_ue) ? t3_ue : t3_ce;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (report[way]) begin
        t3_err.way      = WAY_W'(way);
        t3_err.syndrome = t3_syndrome_q[way];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_fix_q <= 1'b0;
    end else if (t2_move_i) begin
      t3_fix_q <= t2_reads_i && (t2_syndrome != '0);
    end else begin
      t3_fix_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_move_i) begin
      t3_words_q <= t2_words;
      t3_plru_q  <= plru_rdata;
      t3_err_q   <= '0;
    end else if (t3_fix_q) begin
      t3_words_q <= t3_fixed;
      t3_err_q   <= t3_err;
    end
  end

  // The syndromes are needed only in the cycle right after the move, so they load in every cycle.
  always_ff @(posedge clk_i) begin
    t3_syndrome_q <= t2_syndrome;
  end

  assign t3_fix_o  = t3_fix_q;
  assign t3_plru_o = t3_plru_q;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) t3_entries_o[way] = t3_words_q[way].entry;
  end

  // T4
  tag_word_set_t t4_words_q;
  tag_err_t      t4_err_q;

  always_ff @(posedge clk_i) begin
    if (t3_move_i) begin
      t4_words_q <= t3_words_q;
      t4_err_q   <= t3_err_q;
    end
  end

  assign t4_words_o = t4_words_q;
  assign t4_err_o   = t4_err_q;

  // ASSERTIONS
  `SLC_ASSERT(no_read_during_set_write_a, tag_we_q |-> !plru_re_q)
  `SLC_ASSERT(plru_write_not_read_a, plru_we_i && plru_re_q |-> plru_raddr_q != plru_waddr_i)
  `SLC_ASSERT(set_write_address_a, tag_we_q |-> tag_req_q)
  `SLC_ASSERT(no_move_while_fixing_a, t3_fix_q |-> !t3_move_i)

endmodule
