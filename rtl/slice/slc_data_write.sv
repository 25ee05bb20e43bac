// Byte merge and write stage of the data unit.
module slc_data_write
  import slc_pkg::*;
#(
  localparam int unsigned BankW = 2,
  localparam int unsigned RowW = SET_W - BankW + WAY_W + BEAT_IDX_W
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // BEAT IN S1
  input  logic                      fire_i,       // beat leaves S1
  input  logic                      hold_i,       // S1 stalls
  input  logic                      victim_i,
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

  // WRITE STAGE
  output logic                      write_valid_o,
  output logic [BankW-1:0]          write_bank_o,
  output logic [RowW-1:0]           write_row_o,
  output logic [BEAT_W-1:0]         write_data_o,
  output logic [WORDS_PER_BEAT-1:0] write_poison_o,
  output logic                      copied_o      // victim word held in the write stage
);

  `include "slc_assert.svh"

  localparam int unsigned WordStrbW = BEAT_STRB_W / WORDS_PER_BEAT;

  logic                      w_valid_q;
  logic [BankW-1:0]          w_bank_q;
  logic [RowW-1:0]           w_row_q;
  logic [BEAT_W-1:0]         w_data_q;
  logic [WORDS_PER_BEAT-1:0] w_poison_q;
  logic                      copied_q;
  logic                      to_write;
  logic                      copy;
  logic                      load_s1;     // the beat in S1 is written or copied
  logic                      keep;
  logic [BEAT_STRB_W-1:0]    take_wdb;    // byte from the write data buffer
  logic [BEAT_STRB_W-1:0]    take_read;   // byte from the bank
  logic [WORDS_PER_BEAT-1:0] merged_poison;

  // A rewrite finding the beat clean writes nothing. A scrub also writes a beat with an
  // uncorrectable word, so the word is stored as poison and reads stop logging it.
  assign to_write = fire_i &&
                    (full_write_i || rmw_i ||
                     (rewrite_i && ((|read_ce_i) || (scrub_i && (|read_ue_i)))));

  // A stalled victim beat keeps its word in the idle write stage flops, because the
  // bank word is only good in its first cycle.
  assign copy = hold_i && victim_i && !copied_q;

  // BYTE SELECTS
  // The data flops take one of four sources through one-hot selects made once per byte, so
  // each bit needs only an AND-OR.
  assign load_s1 = to_write || copy;
  assign keep    = !load_s1 && !inst_write_i;

  for (genvar byte_index = 0; byte_index < BEAT_STRB_W; byte_index++) begin : g_byte
    logic from_wdb;

    assign from_wdb              = full_write_i || (rmw_i && wdb_i.strb[byte_index]);
    assign take_wdb[byte_index]  = load_s1 && from_wdb;
    assign take_read[byte_index] = load_s1 && !from_wdb;
  end

  // A word keeps its poison unless all eight of its bytes are written.
  always_comb begin
    for (int unsigned word = 0; word < WORDS_PER_BEAT; word++) begin
      if (&take_wdb[word*WordStrbW+:WordStrbW]) begin
        merged_poison[word] = wdb_i.poison[word];
      end else if (|take_wdb[word*WordStrbW+:WordStrbW]) begin
        merged_poison[word] = read_poison_i[word] || wdb_i.poison[word];
      end else begin
        merged_poison[word] = read_poison_i[word];
      end
    end
  end

  // WRITE STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      copied_q  <= 1'b0;
    end else begin
      w_valid_q <= to_write || inst_write_i;
      copied_q  <= hold_i && (copied_q || copy);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned byte_index = 0; byte_index < BEAT_STRB_W; byte_index++) begin
      w_data_q[byte_index*8+:8] <= (w_data_q[byte_index*8+:8] & {8{keep}}) |
                                   (inst_data_i.data[byte_index*8+:8] & {8{inst_write_i}}) |
                                   (wdb_i.data[byte_index*8+:8] & {8{take_wdb[byte_index]}}) |
                                   (read_data_i[byte_index*8+:8] & {8{take_read[byte_index]}});
    end
    if (load_s1) begin
      w_bank_q   <= bank_i;
      w_row_q    <= row_i;
      w_poison_q <= merged_poison;
    end else if (inst_write_i) begin
      w_bank_q   <= inst_bank_i;
      w_row_q    <= inst_row_i;
      w_poison_q <= inst_data_i.poison;
    end
  end

  assign write_valid_o  = w_valid_q;
  assign write_bank_o   = w_bank_q;
  assign write_row_o    = w_row_q;
  assign write_data_o   = w_data_q;
  assign write_poison_o = w_poison_q;
  assign copied_o       = copied_q;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(write_stage_free_a, copy |-> !to_write && !inst_write_i)
  // verilog_format: on

endmodule
