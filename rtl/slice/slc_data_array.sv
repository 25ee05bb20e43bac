// Four bank groups of one slice, with SECDED encode on write and decode on read.
module slc_data_array
  import slc_pkg::*;
  import slc_data_pkg::*;
#(
  localparam int unsigned Banks = 1 << DATA_BANK_W
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,         // centre leaf
  input  logic                                        rst_group_ni,   // slice reset, for the group leaves

  // S0 DECISION, REGISTERED HERE IN THE FLIGHT REGISTER
  input  logic                                        read_i,
  input  logic [DATA_BANK_W-1:0]                      read_bank_i,
  input  logic [DATA_ROW_W-1:0]                       read_row_i,

  // T4 LAUNCH, TAKEN AT THE GROUP ACCESS REGISTERS
  input  logic                                        launch_enable_i,
  input  data_launch_t                                launch_i,

  // WRITE STAGE, AT THE MACROS IN THE NEXT CYCLE
  input  logic                                        write_i,
  input  logic [DATA_BANK_W-1:0]                      write_bank_i,
  input  logic [DATA_ROW_W-1:0]                       write_row_i,
  input  logic [BEAT_W-1:0]                           write_data_i,
  input  logic [WORDS_PER_BEAT-1:0]                   write_poison_i,

  // DECODE IN D
  output logic [WORDS_PER_BEAT-1:0]                   decode_poison_o,

  // SELECT REGISTER, DECODED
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

  // FLIGHT REGISTER
  // The S0 decision is registered here and crosses to the groups in the next cycle, one
  // copy per group so that no flop drives the row pins of all four.
  logic [Banks-1:0][Parts-1:0]             flight_read_q;
  logic [Banks-1:0][DATA_PART_ROW_W-1:0]   flight_row_q;
  logic [Banks-1:0]                        launch_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_read_q   <= '0;
      launch_enable_q <= '0;
    end else begin
      launch_enable_q <= {Banks{launch_enable_i}};
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        for (int unsigned part = 0; part < Parts; part++) begin
          flight_read_q[bank][part] <= read_i && (read_bank_i == DATA_BANK_W'(bank)) &&
                                       (read_row_i[DATA_ROW_W-1-:DATA_PART_W] ==
                                        DATA_PART_W'(part));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (read_i && (read_bank_i == DATA_BANK_W'(bank))) begin
        flight_row_q[bank] <= read_row_i[DATA_PART_ROW_W-1:0];
      end
    end
  end

  // GROUPS
  logic [Banks-1:0][Parts-1:0]     write_part;
  logic [Banks-1:0]                group_load;
  logic [Banks-1:0][BankWordW-1:0] group_word;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    for (genvar part = 0; part < Parts; part++) begin : g_select
      assign write_part[bank][part] = write_i && (write_bank_i == DATA_BANK_W'(bank)) &&
                                      (write_row_i[DATA_ROW_W-1-:DATA_PART_W] == DATA_PART_W'(part));
    end

    slc_data_group #(
      .BANK(bank)
    ) u_group (
      .clk_i           (clk_i),
      .rst_ni          (rst_group_ni),
      .read_i          (flight_read_q[bank]),
      .read_row_i      (flight_row_q[bank]),
      .launch_enable_i (launch_enable_q[bank]),
      .launch_i        (launch_i),
      .write_i         (write_part[bank]),
      .write_row_i     (write_row_i[DATA_PART_ROW_W-1:0]),
      .write_word_i    (write_word),
      .load_o          (group_load[bank]),
      .word_o          (group_word[bank])
    );
  end

  // READ SELECT
  // Nothing past the flight register stalls, and at most one read enters the groups per
  // cycle, so exactly the group loaded at the last edge holds the word of the beat in D.
  logic [Banks-1:0]     select_q;
  logic [BankWordW-1:0] read_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else begin
      select_q <= group_load;
    end
  end

  always_comb begin
    read_word = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      read_word = read_word | (group_word[bank] & {BankWordW{select_q[bank]}});
    end
  end

  // DECODE
  // The decoders sit behind the select in D, so that every S1 output leaves the select
  // register. The select is done about 650 ps after the group register in the placed unit.
  logic [BEAT_W-1:0]                           decoded_data;
  logic [WORDS_PER_BEAT-1:0][DATA_CHECK_W-1:0] decoded_syndrome;
  logic [WORDS_PER_BEAT-1:0]                   decoded_ce;
  logic [WORDS_PER_BEAT-1:0]                   decoded_ue;
  logic [WORDS_PER_BEAT-1:0]                   decoded_poison;

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_decode
    slc_ecc_data_dec u_decode (
      .word_i     (read_word[word*DATA_WORD_W+:DATA_WORD_W]),
      .data_o     (decoded_data[word*WordW+:WordW]),
      .syndrome_o (decoded_syndrome[word]),
      .ce_o       (decoded_ce[word]),
      .ue_o       (decoded_ue[word]),
      .poison_o   (decoded_poison[word])
    );
  end

  assign decode_poison_o = decoded_poison;

  // SELECT REGISTER
  logic select_valid;

  assign select_valid = |select_q;

  always_ff @(posedge clk_i) begin
    if (select_valid) begin
      data_o     <= decoded_data;
      syndrome_o <= decoded_syndrome;
      ce_o       <= decoded_ce;
      ue_o       <= decoded_ue;
      poison_o   <= decoded_poison;
    end
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(one_group_load_a, $onehot0(group_load))
  `SLC_ASSERT(select_one_hot_a, $onehot0(select_q))
  `SLC_ASSERT(one_flight_a, $onehot0(flight_read_q))
  `SLC_ASSERT(flight_not_written_a, (flight_read_q & write_part) == '0)
  // verilog_format: on

endmodule
