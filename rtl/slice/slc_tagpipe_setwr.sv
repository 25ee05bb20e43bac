// Set write of the tag pipeline: the set and PLRU bits written in the cycle after a commit.
module slc_tagpipe_setwr
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,

  // Commit in T4
  input  logic               plru_write_i,   // commit with a PLRU write
  input  logic [SET_W-1:0]   set_i,
  input  tag_word_set_t      words_i,        // T4 set as codewords
  input  logic [WAYS-1:0]    restamp_i,      // ways whose stamp moves one epoch on
  input  logic               clear_i,        // initialization: every way invalid
  input  logic               entry_write_i,  // entry_i replaces way_i
  input  logic [WAY_W-1:0]   way_i,
  input  tag_entry_t         entry_i,
  input  logic               plru_touch_i,   // otherwise the PLRU bits are cleared
  input  logic [PLRU_W-1:0]  plru_i,         // PLRU bits read at T1

  // Writes of the next cycle. The set write enable is registered in the set store.
  output tag_word_set_t      tag_wdata_o,
  output logic [WAYS-1:0]    restamp_o,      // ways this cycle's set write restamps
  output logic               plru_we_o,
  output logic [SET_W-1:0]   plru_waddr_o,
  output logic [PLRU_W-1:0]  plru_wdata_o
);

  // SET WRITE DATA
  // The set is written the cycle after its commit from the codewords of T4. Restamps and the
  // clear are applied here, and the one way with new contents is the only one encoded.
  // A cleared set is the encoding of zero in every way, so the clear only forces the
  // replacement word to zero and selects it for all ways.
  // The registers load in every cycle, because they are read only after a set write.
  tag_word_set_t   sw_words_q;
  logic [WAYS-1:0] sw_restamp_q;
  logic            sw_clear_q;
  logic [WAYS-1:0] sw_new_q;       // ways that take the new word
  tag_entry_t      sw_entry_q;
  tag_word_t       sw_way_word;
  tag_word_t       sw_new_word;

  always_ff @(posedge clk_i) begin
    sw_words_q       <= words_i;
    sw_restamp_q     <= restamp_i;
    sw_clear_q       <= clear_i;
    sw_new_q         <= clear_i ? '1 : (entry_write_i ? WAYS'(1) << way_i : '0);
    sw_entry_q       <= entry_i;
  end

  slc_ecc_tag_enc u_enc (
    .data_i (sw_entry_q),
    .word_o (sw_way_word)
  );

  assign sw_new_word = sw_clear_q ? '0 : sw_way_word;
  assign restamp_o   = sw_restamp_q & ~sw_new_q;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (sw_new_q[way]) begin
        tag_wdata_o[way] = sw_new_word;
      end else if (sw_restamp_q[way]) begin
        tag_wdata_o[way] = restamp_word(sw_words_q[way]);
      end else begin
        tag_wdata_o[way] = sw_words_q[way];
      end
    end
  end

  // PLRU WRITE
  // The write is registered to keep the decided way off the macro pins. It lands together
  // with the set write, before any op of the set can read again.
  logic              plru_we_q;
  logic [SET_W-1:0]  plru_waddr_q;
  logic [PLRU_W-1:0] plru_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plru_we_q <= 1'b0;
    end else begin
      plru_we_q <= plru_write_i;
    end
  end

  // Kept apart from the equal set field of the commit record, which leaves at a port.
  (* keep *)
  always_ff @(posedge clk_i) begin
    plru_waddr_q <= set_i;
    plru_wdata_q <= plru_touch_i ? plru_update(plru_i, way_i) : '0;
  end

  assign plru_we_o    = plru_we_q;
  assign plru_waddr_o = plru_waddr_q;
  assign plru_wdata_o = plru_wdata_q;

endmodule
