// Data error events and correctable error rewrite requests of one slice.
module slc_data_err
  import slc_pkg::*;
(
  input  logic                                        clk_i,
  input  logic                                        rst_ni,

  // BEAT IN S1
  input  logic                                        fresh_i,     // first S1 cycle of a beat
  input  logic                                        fire_i,      // beat leaves S1
  input  logic                                        reads_bank_i,
  input  logic                                        hit_read_i,
  input  logic                                        rewrite_i,
  input  logic                                        scrub_i,
  input  logic                                        quiet_i,     // passed a rewrite of its row
  input  logic                                        quiet_ue_i,  // which leaves no bad word
  input  logic [SET_W-1:0]                            set_i,
  input  logic [WAY_W-1:0]                            way_i,
  input  line_addr_t                                  line_i,
  input  logic [WORDS_PER_BEAT-1:0][DATA_CHECK_W-1:0] syndrome_i,
  input  logic [WORDS_PER_BEAT-1:0]                   ce_i,
  input  logic [WORDS_PER_BEAT-1:0]                   ue_i,

  // OUTPUTS
  output logic                                        rcw_valid_o,
  input  logic                                        rcw_ready_i,
  output rcw_req_t                                    rcw_o,
  output err_evt_t                                    err_evt_o
);

  `include "slc_assert.svh"

  logic                    any_ce;
  logic                    any_ue;
  logic                    report;
  logic [DATA_CHECK_W-1:0] first_ue_syndrome;
  logic [DATA_CHECK_W-1:0] first_ce_syndrome;

  assign any_ce = reads_bank_i && (|ce_i);
  assign any_ue = reads_bank_i && (|ue_i);

  // FIRST FAILING WORD
  always_comb begin
    first_ue_syndrome = '0;
    first_ce_syndrome = '0;
    for (int word = WORDS_PER_BEAT - 1; word >= 0; word--) begin
      if (ue_i[word]) first_ue_syndrome = syndrome_i[word];
      if (ce_i[word]) first_ce_syndrome = syndrome_i[word];
    end
  end

  // EVENTS
  // Events are taken in the first S1 cycle, while the bank word is good. A rewrite does
  // not log again the error that requested it, but a scrub logs what it finds.
  // A quiet read went ahead of an older rewrite or scrub of its row and logs only what
  // would still be there after that op: an uncorrectable word in a beat that a rewrite
  // leaves alone because it has no correctable word.
  always_comb begin
    if (quiet_i) begin
      report = any_ue && !any_ce && !quiet_ue_i;
    end else begin
      report = any_ue || (any_ce && (!rewrite_i || scrub_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_evt_o <= '0;
    end else begin
      err_evt_o.valid    <= fresh_i && report;
      err_evt_o.kind     <= any_ue ? ERR_DATA_UE : ERR_DATA_CE;
      err_evt_o.set      <= set_i;
      err_evt_o.way      <= way_i;
      err_evt_o.line     <= line_i;
      err_evt_o.syndrome <= any_ue ? first_ue_syndrome : first_ce_syndrome;
    end
  end

  // REWRITE REQUESTS
  // Requests are dropped while two are waiting. The error stays corrected on every
  // read and is logged again, so nothing is lost but the early repair.
  rcw_req_t push_data;
  logic     push;
  logic     push_ready;

  assign push           = fire_i && hit_read_i && any_ce && !quiet_i;
  assign push_data.set  = set_i;
  assign push_data.way  = way_i;
  assign push_data.line = line_i;

  slc_data_fifo #(
    .T     (rcw_req_t),
    .DEPTH (2)
  ) u_rcw_fifo (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (push && push_ready),
    .push_ready_o (push_ready),
    .push_data_i  (push_data),
    .pop_valid_o  (rcw_valid_o),
    .pop_ready_i  (rcw_ready_i),
    .pop_data_o   (rcw_o),
    // verilator lint_off PINCONNECTEMPTY
    // Only the full flag of the rewrite FIFO matters.
    .count_o      ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(fresh_before_fire_a, fire_i && !fresh_i |-> !hit_read_i)
  `SLC_ASSERT(quiet_read_only_a, fresh_i && quiet_i |-> hit_read_i && !rewrite_i)
  // verilog_format: on

endmodule
