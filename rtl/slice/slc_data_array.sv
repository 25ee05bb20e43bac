// Four single-port data banks of one slice, with SECDED encode on write and decode on read.
module slc_data_array
  import slc_pkg::*;
#(
  localparam int unsigned BankW = 2,
  localparam int unsigned RowW = SET_W - BankW + WAY_W + BEAT_IDX_W
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,

  // ACCESS
  input  logic                                     read_i,
  input  logic [BankW-1:0]                         read_bank_i,
  input  logic [RowW-1:0]                          read_row_i,
  input  logic                                     write_i,
  input  logic [BankW-1:0]                         write_bank_i,
  input  logic [RowW-1:0]                          write_row_i,
  input  logic [BEAT_W-1:0]                        write_data_i,
  input  logic [WORDS_PER_BEAT-1:0]                write_poison_i,

  // LAST READ, CORRECTED
  output logic [BEAT_W-1:0]                        data_o,
  output logic [WORDS_PER_BEAT-1:0][DATA_CHECK_W-1:0] syndrome_o,
  output logic [WORDS_PER_BEAT-1:0]                ce_o,
  output logic [WORDS_PER_BEAT-1:0]                ue_o,
  output logic [WORDS_PER_BEAT-1:0]                poison_o
);

  `include "slc_assert.svh"

  localparam int unsigned Banks = 1 << BankW;
  localparam int unsigned Rows = 1 << RowW;
  localparam int unsigned BankWordW = WORDS_PER_BEAT * DATA_WORD_W;
  localparam int unsigned WordW = BEAT_W / WORDS_PER_BEAT;

  logic [BankWordW-1:0]            write_word;
  logic [Banks-1:0][BankWordW-1:0] bank_rdata;
  logic [BankW-1:0]                read_bank_q;
  logic [BankWordW-1:0]            read_word;

  // ENCODE
  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_encode
    slc_ecc_data_enc u_encode (
      .data_i   (write_data_i[word*WordW+:WordW]),
      .poison_i (write_poison_i[word]),
      .word_o   (write_word[word*DATA_WORD_W+:DATA_WORD_W])
    );
  end

  // BANKS
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic read_here;
    logic write_here;

    assign read_here  = read_i && (read_bank_i == BankW'(bank));
    assign write_here = write_i && (write_bank_i == BankW'(bank));

    slc_ram_sp #(
      .WIDTH (BankWordW),
      .DEPTH (Rows)
    ) u_ram (
      .clk_i   (clk_i),
      .req_i   (read_here || write_here),
      .we_i    (write_here),
      .addr_i  (write_here ? write_row_i : read_row_i),
      .wdata_i (write_word),
      .rdata_o (bank_rdata[bank])
    );

    `SLC_ASSERT(one_access_a, !(read_here && write_here))
  end

  // A bank keeps its read word until it is read again, so the decode holds with it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= '0;
    end else if (read_i) begin
      read_bank_q <= read_bank_i;
    end
  end

  assign read_word = bank_rdata[read_bank_q];

  // DECODE
  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_decode
    slc_ecc_data_dec u_decode (
      .word_i     (read_word[word*DATA_WORD_W+:DATA_WORD_W]),
      .data_o     (data_o[word*WordW+:WordW]),
      .syndrome_o (syndrome_o[word]),
      .ce_o       (ce_o[word]),
      .ue_o       (ue_o[word]),
      .poison_o   (poison_o[word])
    );
  end

endmodule
