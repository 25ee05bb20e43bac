// Byte merge, merge stage and write stage of the data unit.
module slc_data_write
  import slc_pkg::*;
#(
  localparam int unsigned BankW = 2,
  localparam int unsigned RowW = SET_W - BankW + WAY_W + BEAT_IDX_W
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // BEAT IN S1
  input  logic                      valid_i,
  input  logic                      full_write_i, // whole beat from the write data buffer
  input  logic                      rmw_i,
  input  logic                      rewrite_i,
  input  logic                      scrub_i,
  input  logic [BankW-1:0]          bank_i,
  input  logic [RowW-1:0]           row_i,
  input  beat_t                     wdb_i,
  input  logic [BEAT_W-1:0]         read_data_i,
  input  logic [WORDS_PER_BEAT-1:0] read_poison_i,
  input  logic [WORDS_PER_BEAT-1:0] read_ce_i,
  input  logic [WORDS_PER_BEAT-1:0] read_ue_i,

  // INSTALL BEAT
  input  logic                      inst_write_i,
  input  logic [BankW-1:0]          inst_bank_i,
  input  logic [RowW-1:0]           inst_row_i,
  // verilator lint_off UNUSEDSIGNAL
  // An installed line is always whole, so its strobes are not looked at.
  input  beat_t                     inst_data_i,
  // verilator lint_on UNUSEDSIGNAL

  // MERGE STAGE
  output logic                      merge_valid_o,
  output logic [BankW-1:0]          merge_bank_o,
  output logic [RowW-1:0]           merge_row_o,

  // WRITE STAGE
  output logic                      write_valid_o,
  output logic [BankW-1:0]          write_bank_o,
  output logic [RowW-1:0]           write_row_o,
  output logic [BEAT_W-1:0]         write_data_o,
  output logic [WORDS_PER_BEAT-1:0] write_poison_o
);

  `include "slc_assert.svh"

  localparam int unsigned WordStrbW = BEAT_STRB_W / WORDS_PER_BEAT;

  logic                      m_valid_q;
  logic [BankW-1:0]          m_bank_q;
  logic [RowW-1:0]           m_row_q;
  logic [BEAT_W-1:0]         m_data_q;
  logic [WORDS_PER_BEAT-1:0] m_poison_q;
  logic                      w_valid_q;
  logic [BankW-1:0]          w_bank_q;
  logic [RowW-1:0]           w_row_q;
  logic [BEAT_W-1:0]         w_data_q;
  logic [WORDS_PER_BEAT-1:0] w_poison_q;
  logic                      to_write;
  logic [BEAT_STRB_W-1:0]    from_wdb;    // byte from the write data buffer
  logic [BEAT_W-1:0]         merged_data;
  logic [WORDS_PER_BEAT-1:0] merged_poison;

  // A rewrite finding the beat clean writes nothing. A scrub also writes a beat with an
  // uncorrectable word, so the word is stored as poison and reads stop logging it.
  assign to_write = valid_i &&
                    (full_write_i || rmw_i ||
                     (rewrite_i && ((|read_ce_i) || (scrub_i && (|read_ue_i)))));

  // BYTE MERGE
  // The byte selects come from the op and the strobes alone, so the corrected word only
  // passes one mux to the merge stage. Whether the beat is written at all depends on the
  // decode and goes to the valid flag only.
  for (genvar byte_index = 0; byte_index < BEAT_STRB_W; byte_index++) begin : g_byte
    assign from_wdb[byte_index] = full_write_i || (rmw_i && wdb_i.strb[byte_index]);
    assign merged_data[byte_index*8+:8] = from_wdb[byte_index] ? wdb_i.data[byte_index*8+:8] :
                                                                 read_data_i[byte_index*8+:8];
  end

  // A word keeps its poison unless all eight of its bytes are written.
  always_comb begin
    for (int unsigned word = 0; word < WORDS_PER_BEAT; word++) begin
      if (&from_wdb[word*WordStrbW+:WordStrbW]) begin
        merged_poison[word] = wdb_i.poison[word];
      end else if (|from_wdb[word*WordStrbW+:WordStrbW]) begin
        merged_poison[word] = read_poison_i[word] || wdb_i.poison[word];
      end else begin
        merged_poison[word] = read_poison_i[word];
      end
    end
  end

  // MERGE STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
    end else begin
      m_valid_q <= to_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (to_write) begin
      m_data_q   <= merged_data;
      m_poison_q <= merged_poison;
      m_bank_q   <= bank_i;
      m_row_q    <= row_i;
    end
  end

  // WRITE STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else begin
      w_valid_q <= m_valid_q || inst_write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inst_write_i) begin
      w_bank_q   <= inst_bank_i;
      w_row_q    <= inst_row_i;
      w_data_q   <= inst_data_i.data;
      w_poison_q <= inst_data_i.poison;
    end else if (m_valid_q) begin
      w_bank_q   <= m_bank_q;
      w_row_q    <= m_row_q;
      w_data_q   <= m_data_q;
      w_poison_q <= m_poison_q;
    end
  end

  assign merge_valid_o  = m_valid_q;
  assign merge_bank_o   = m_bank_q;
  assign merge_row_o    = m_row_q;
  assign write_valid_o  = w_valid_q;
  assign write_bank_o   = w_bank_q;
  assign write_row_o    = w_row_q;
  assign write_data_o   = w_data_q;
  assign write_poison_o = w_poison_q;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(write_stage_free_a, !(m_valid_q && inst_write_i))
  // verilog_format: on

endmodule
