// Exhaustive error patterns on the (72,64) data code, including poisoned words.
module tb_ecc;
  import slc_ecc_pkg::*;

  localparam int unsigned CodeW = DATA_K + DATA_R;
  localparam int unsigned RandomValues = 160;
  localparam int unsigned FullPairValues = 24;
  localparam int unsigned WatchdogCycles = 4_000_000;

  logic              clk;
  logic [DATA_K-1:0] enc_data;
  logic              enc_poison;
  logic [CodeW-1:0]  enc_word;
  logic [CodeW-1:0]  dec_word;
  logic [DATA_K-1:0] dec_data;
  logic [DATA_R-1:0] dec_syndrome;
  logic              dec_ce;
  logic              dec_ue;
  logic              dec_poison;

  int unsigned errors;
  int unsigned checks;
  int unsigned cycles;

  slc_ecc_data_enc u_enc (
    .data_i   (enc_data),
    .poison_i (enc_poison),
    .word_o   (enc_word)
  );

  slc_ecc_data_dec u_dec (
    .word_i     (dec_word),
    .data_o     (dec_data),
    .syndrome_o (dec_syndrome),
    .ce_o       (dec_ce),
    .ue_o       (dec_ue),
    .poison_o   (dec_poison)
  );

  // WATCHDOG
  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $display("RESULT: FAIL watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // CHECKS
  function automatic void fail(string what, logic [DATA_K-1:0] data, int a, int b);
    errors++;
    if (errors <= 20) $display("ERROR %s data=%h bits %0d %0d", what, data, a, b);
  endfunction

  task automatic encode(input logic [DATA_K-1:0] data, input logic poison,
                        output logic [CodeW-1:0] word);
    enc_data   = data;
    enc_poison = poison;
    #1;
    word = enc_word;
  endtask

  task automatic decode(input logic [CodeW-1:0] word);
    dec_word = word;
    #1;
    checks++;
  endtask

  task automatic check_value(input logic [DATA_K-1:0] data, input bit all_pairs);
    logic [CodeW-1:0] clean;
    logic [CodeW-1:0] poisoned;

    encode(data, 1'b0, clean);
    encode(data, 1'b1, poisoned);

    // clean word
    decode(clean);
    if (dec_data !== data || dec_ce || dec_ue || dec_poison || dec_syndrome != '0) begin
      fail("clean word not clean", data, -1, -1);
    end

    // single flips are corrected
    for (int a = 0; a < CodeW; a++) begin
      decode(clean ^ (CodeW'(1) << a));
      if (dec_data !== data || !dec_ce || dec_ue || dec_poison) fail("single flip", data, a, -1);
    end

    // double flips are detected
    for (int a = 0; a < CodeW; a++) begin
      for (int b = a + 1; b < CodeW; b++) begin
        if (all_pairs || ($urandom_range(0, 15) == 0)) begin
          decode(clean ^ (CodeW'(1) << a) ^ (CodeW'(1) << b));
          if (dec_ce || !dec_ue || !dec_poison) fail("double flip", data, a, b);
        end
      end
    end

    // poison is recognized and is never a data error
    decode(poisoned);
    if (dec_data !== data || dec_ce || dec_ue || !dec_poison) fail("poison", data, -1, -1);

    // poison plus one flip stays uncorrectable
    for (int a = 0; a < CodeW; a++) begin
      decode(poisoned ^ (CodeW'(1) << a));
      if (dec_ce || !dec_poison || dec_syndrome == '0) fail("poison and flip", data, a, -1);
    end
  endtask

  // Check bits of the clean code computed here from the parity-check matrix rule
  // (weight-3 columns, then weight-5, ascending), apart from the package.
  function automatic logic [DATA_R-1:0] model_check(logic [DATA_K-1:0] data);
    logic [DATA_R-1:0] check;
    int unsigned column;
    check  = '0;
    column = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < 256; value++) begin
        if ($countones(value) == weight && column < DATA_K) begin
          if (data[column]) check ^= DATA_R'(value);
          column++;
        end
      end
    end
    return check;
  endfunction

  initial begin
    int unsigned seed;
    logic [DATA_K-1:0] data;
    logic [CodeW-1:0] word;
    int unsigned found;

    errors = 0;
    checks = 0;
    cycles = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // corner values
    check_value('0, 1'b1);
    check_value('1, 1'b1);
    check_value({32{2'b01}}, 1'b1);
    check_value({32{2'b10}}, 1'b1);
    check_value({8{8'h0F}}, 1'b0);
    for (int bit_index = 0; bit_index < DATA_K; bit_index++) begin
      check_value(DATA_K'(1) << bit_index, bit_index < 4);
      check_value(~(DATA_K'(1) << bit_index), 1'b0);
    end

    // values whose clean check bits equal the poison mask or lie one flip from it
    found = 0;
    for (int attempt = 0; attempt < 200000 && found < 12; attempt++) begin
      data = {$urandom, $urandom};
      if ($countones(model_check(data) ^ DATA_POISON_MASK) <= 1) begin
        check_value(data, found < 4);
        found++;
      end
    end
    if (found == 0) fail("no data value near the poison mask found", '0, -1, -1);

    // random values, also checked against the independent encoder
    for (int value = 0; value < RandomValues; value++) begin
      data = {$urandom, $urandom};
      encode(data, 1'b0, word);
      if (word[CodeW-1:DATA_K] !== model_check(data)) fail("check bits", data, -1, -1);
      check_value(data, value < FullPairValues);
    end

    $display("%0d decodes, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule
