// Four bank groups of one slice, with SECDED encode on write and decode on read.
module slc_data_array
  import slc_pkg::*;
  import slc_data_pkg::*;
#(
  localparam int unsigned Banks = 1 << DATA_BANK_W
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic [Banks-1:0]                            rst_group_ni,

  // ACCESS, AT THE MACROS IN THE NEXT CYCLE
  input  logic                                        read_i,
  input  logic [DATA_BANK_W-1:0]                      read_bank_i,
  input  logic [DATA_ROW_W-1:0]                       read_row_i,
  input  logic                                        hold_i,         // repeat the held read
  input  logic                                        write_i,
  input  logic [DATA_BANK_W-1:0]                      write_bank_i,
  input  logic [DATA_ROW_W-1:0]                       write_row_i,
  input  logic [BEAT_W-1:0]                           write_data_i,
  input  logic [WORDS_PER_BEAT-1:0]                   write_poison_i,

  // WORD OF THE SELECT REGISTER, CORRECTED
  output logic [BEAT_W-1:0]                           data_o,
  output logic [WORDS_PER_BEAT-1:0][DATA_CHECK_W-1:0] syndrome_o,
  output logic [WORDS_PER_BEAT-1:0]                   ce_o,
  output logic [WORDS_PER_BEAT-1:0]                   ue_o,
  output logic [WORDS_PER_BEAT-1:0]                   poison_o
);

  `include "slc_assert.svh"

  localparam int unsigned Parts = 1 << DATA_PART_W;
  localparam int unsigned BankWordW = WORDS_PER_BEAT * DATA_WORD_W;
  localparam int unsigned WordW = BEAT_W / WORDS_PER_BEAT;

  // ENCODE
  // The word is encoded once here and registered at every group.
  logic [BankWordW-1:0] write_word;

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_encode
    slc_ecc_data_enc u_encode (
      .data_i   (write_data_i[word*WordW+:WordW]),
      .poison_i (write_poison_i[word]),
      .word_o   (write_word[word*DATA_WORD_W+:DATA_WORD_W])
    );
  end

  // GROUPS
  logic [Banks-1:0][Parts-1:0]     read_part;
  logic [Banks-1:0][Parts-1:0]     write_part;
  logic [Banks-1:0]                group_load;
  logic [Banks-1:0][BankWordW-1:0] group_word;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    for (genvar part = 0; part < Parts; part++) begin : g_select
      assign read_part[bank][part]  = read_i && (read_bank_i == DATA_BANK_W'(bank)) &&
                                      (read_row_i[DATA_ROW_W-1-:DATA_PART_W] == DATA_PART_W'(part));
      assign write_part[bank][part] = write_i && (write_bank_i == DATA_BANK_W'(bank)) &&
                                      (write_row_i[DATA_ROW_W-1-:DATA_PART_W] == DATA_PART_W'(part));
    end

    slc_data_group u_group (
      .clk_i        (clk_i),
      .rst_ni       (rst_group_ni[bank]),
      .read_i       (read_part[bank]),
      .read_row_i   (read_row_i[DATA_PART_ROW_W-1:0]),
      .hold_i       (hold_i),
      .write_i      (write_part[bank]),
      .write_row_i  (write_row_i[DATA_PART_ROW_W-1:0]),
      .write_word_i (write_word),
      .load_o       (group_load[bank]),
      .word_o       (group_word[bank])
    );
  end

  // READ SELECT
  // At most one read enters the groups per cycle, so at most one group register loads
  // at an edge, and the last one loaded holds the word of the beat in D.
  logic [Banks-1:0]     select_q;
  logic [BankWordW-1:0] read_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else if (|group_load) begin
      select_q <= group_load;
    end
  end

  always_comb begin
    read_word = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      read_word = read_word | (group_word[bank] & {BankWordW{select_q[bank]}});
    end
  end

  // SELECT REGISTER
  // The register takes the word of the beat in D in its first D cycle only, like the
  // group registers. The victim in a stalled S1 has its word copied in that cycle, and
  // the group word of the beat in D may be overwritten by the beat in G at the same edge.
  logic                 select_hold_q;  // the stages stood still in the last cycle
  logic [BankWordW-1:0] select_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_hold_q <= 1'b0;
    end else begin
      select_hold_q <= hold_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!select_hold_q) select_word_q <= read_word;
  end

  // DECODE
  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_decode
    slc_ecc_data_dec u_decode (
      .word_i     (select_word_q[word*DATA_WORD_W+:DATA_WORD_W]),
      .data_o     (data_o[word*WordW+:WordW]),
      .syndrome_o (syndrome_o[word]),
      .ce_o       (ce_o[word]),
      .ue_o       (ue_o[word]),
      .poison_o   (poison_o[word])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Group words not yet taken by the select register. A launch that met an issued read
  // would leave two of them.
  logic [Banks-1:0] waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= (select_hold_q ? waiting_q : '0) | group_load;
    end
  end

  // verilog_format: off
  `SLC_ASSERT(one_group_load_a, $onehot0(group_load))
  `SLC_ASSERT(select_one_hot_a, $onehot0(select_q))
  `SLC_ASSERT(one_word_waiting_a, $onehot0(waiting_q))
  `SLC_ASSERT(no_word_lost_a, select_hold_q && (|group_load) |-> !(|waiting_q))
  `SLC_ASSERT(select_follows_word_a, !select_hold_q && (|waiting_q) |-> select_q == waiting_q)
  `SLC_ASSERT(one_access_a, read_i && write_i |-> read_bank_i != write_bank_i)
  // verilog_format: on
`endif

endmodule
