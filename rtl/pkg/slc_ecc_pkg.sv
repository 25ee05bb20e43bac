// SECDED codes for tag entries (36,29) and data words (72,64).
package slc_ecc_pkg;

  localparam int unsigned TAG_K = 29;
  localparam int unsigned TAG_R = 7;
  localparam int unsigned DATA_K = 64;
  localparam int unsigned DATA_R = 8;

  // Poisoned data words store their check bits XORed with this mask. It has odd
  // weight and is no column of the code, so a poisoned word that takes one more
  // bit flip decodes as an even, uncorrectable syndrome and never as clean data.
  localparam logic [DATA_R-1:0] DATA_POISON_MASK = 8'h7F;

  // H MATRIX COLUMNS
  // Odd-weight (Hsiao) columns in ascending order: weight 3 first, then weight 5.
  function automatic logic [TAG_K-1:0][TAG_R-1:0] tag_columns();
    logic [TAG_K-1:0][TAG_R-1:0] columns;
    int unsigned count;
    count = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < (1 << TAG_R); value++) begin
        if ($countones(value) == weight && count < TAG_K) begin
          columns[count] = TAG_R'(value);
          count++;
        end
      end
    end
    return columns;
  endfunction

  function automatic logic [DATA_K-1:0][DATA_R-1:0] data_columns();
    logic [DATA_K-1:0][DATA_R-1:0] columns;
    int unsigned count;
    count = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < (1 << DATA_R); value++) begin
        if ($countones(value) == weight && count < DATA_K) begin
          columns[count] = DATA_R'(value);
          count++;
        end
      end
    end
    return columns;
  endfunction

  localparam logic [TAG_K-1:0][TAG_R-1:0] TAG_H = tag_columns();
  localparam logic [DATA_K-1:0][DATA_R-1:0] DATA_H = data_columns();

  // ENCODERS
  function automatic logic [TAG_R-1:0] tag_check(logic [TAG_K-1:0] data);
    logic [TAG_R-1:0] check;
    check = '0;
    for (int unsigned index = 0; index < TAG_K; index++) begin
      if (data[index]) check ^= TAG_H[index];
    end
    return check;
  endfunction

  function automatic logic [DATA_R-1:0] data_check(logic [DATA_K-1:0] data);
    logic [DATA_R-1:0] check;
    check = '0;
    for (int unsigned index = 0; index < DATA_K; index++) begin
      if (data[index]) check ^= DATA_H[index];
    end
    return check;
  endfunction

endpackage
