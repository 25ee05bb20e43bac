// Four single-port data banks of one slice, with SECDED encode on write and decode on read.
module slc_data_array
  import slc_pkg::*;
#(
  localparam int unsigned BankW = 2,
  localparam int unsigned RowW = SET_W - BankW + WAY_W + BEAT_IDX_W
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,

  // ACCESS, AT THE MACROS IN THE NEXT CYCLE
  input  logic                                     read_i,
  input  logic [BankW-1:0]                         read_bank_i,
  input  logic [RowW-1:0]                          read_row_i,
  input  logic                                     hold_i,        // repeat the last read
  input  logic                                     write_i,
  input  logic [BankW-1:0]                         write_bank_i,
  input  logic [RowW-1:0]                          write_row_i,
  input  logic [BEAT_W-1:0]                        write_data_i,
  input  logic [WORDS_PER_BEAT-1:0]                write_poison_i,

  // WORD OF THE LAST MACRO READ, CORRECTED
  output logic [BEAT_W-1:0]                        data_o,
  output logic [WORDS_PER_BEAT-1:0][DATA_CHECK_W-1:0] syndrome_o,
  output logic [WORDS_PER_BEAT-1:0]                ce_o,
  output logic [WORDS_PER_BEAT-1:0]                ue_o,
  output logic [WORDS_PER_BEAT-1:0]                poison_o
);

  `include "slc_assert.svh"

  localparam int unsigned Banks = 1 << BankW;
  localparam int unsigned PartRowW = 11;  // 2048 rows, one macro deep
  localparam int unsigned PartW = RowW - PartRowW;
  localparam int unsigned Parts = 1 << PartW;
  localparam int unsigned BankWordW = WORDS_PER_BEAT * DATA_WORD_W;
  localparam int unsigned WordW = BEAT_W / WORDS_PER_BEAT;

  logic [BankWordW-1:0]                       write_word;
  logic [Banks-1:0][Parts-1:0]                read_here;
  logic [Banks-1:0][Parts-1:0]                write_here;
  logic [Banks-1:0][Parts-1:0]                read_next;
  logic [Banks-1:0]                           write_bank;

  // MACRO INPUTS
  // Every part has its own request flop and every bank its own address and write
  // enable flops, so nothing is decoded between the flops and the macros. The
  // encoded write word is shared by all parts.
  logic [Banks-1:0][Parts-1:0]                req_q;
  logic [Banks-1:0]                           write_q;
  logic [Banks-1:0][PartRowW-1:0]             addr_q;
  logic [BankWordW-1:0]                       wdata_q;
  logic [Banks-1:0][Parts-1:0]                read_q;   // part read in the last cycle
  logic [Banks-1:0][Parts-1:0][BankWordW-1:0] part_rdata;
  logic [BankWordW-1:0]                       read_word;

  // ENCODE
  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_encode
    slc_ecc_data_enc u_encode (
      .data_i   (write_data_i[word*WordW+:WordW]),
      .poison_i (write_poison_i[word]),
      .word_o   (write_word[word*DATA_WORD_W+:DATA_WORD_W])
    );
  end

  // ACCESS REGISTERS
  // A held read stays in its request and address. A write never goes to the bank of a
  // held read.
  for (genvar bank = 0; bank < Banks; bank++) begin : g_next
    assign write_bank[bank] = write_i && (write_bank_i == BankW'(bank));

    for (genvar part = 0; part < Parts; part++) begin : g_part
      assign read_here[bank][part]  = read_i && (read_bank_i == BankW'(bank)) &&
                                      (read_row_i[RowW-1-:PartW] == PartW'(part));
      assign write_here[bank][part] = write_bank[bank] &&
                                      (write_row_i[RowW-1-:PartW] == PartW'(part));
      assign read_next[bank][part]  = hold_i ? (req_q[bank][part] && !write_q[bank]) :
                                               read_here[bank][part];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q   <= '0;
      write_q <= '0;
      read_q  <= '0;
    end else begin
      req_q   <= read_next | write_here;
      write_q <= write_bank;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        read_q[bank] <= req_q[bank] & {Parts{!write_q[bank]}};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wdata_q <= write_word;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (write_bank[bank]) begin
        addr_q[bank] <= write_row_i[PartRowW-1:0];
      end else if (!hold_i && (|read_here[bank])) begin
        addr_q[bank] <= read_row_i[PartRowW-1:0];
      end
    end
  end

  // BANKS
  // A bank is four parts of 2048 rows each, so that the read select below covers
  // the macro rows of all banks in one AND-OR.
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    for (genvar part = 0; part < Parts; part++) begin : g_part
      slc_ram_sp #(
        .WIDTH (BankWordW),
        .DEPTH (1 << PartRowW)
      ) u_ram (
        .clk_i   (clk_i),
        .req_i   (req_q[bank][part]),
        .we_i    (write_q[bank]),
        .addr_i  (addr_q[bank]),
        .wdata_i (wdata_q),
        .rdata_o (part_rdata[bank][part])
      );
    end
  end

  // READ MUX
  // The select is one-hot. A part that was not read drives undefined data and is masked.
  always_comb begin
    read_word = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned part = 0; part < Parts; part++) begin
        read_word = read_word | (part_rdata[bank][part] & {BankWordW{read_q[bank][part]}});
      end
    end
  end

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

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(read_one_hot_a, $onehot0(read_q))
  `SLC_ASSERT(one_access_a, read_i && !hold_i && write_i |-> read_bank_i != write_bank_i)
  `SLC_ASSERT(held_bank_not_written_a, hold_i && write_i |-> !(|read_next[write_bank_i]))
  // verilog_format: on

  for (genvar bank = 0; bank < Banks; bank++) begin : g_check
    // verilog_format: off
    `SLC_ASSERT(one_part_per_bank_a, $onehot0(req_q[bank]))
    // verilog_format: on
  end

endmodule
