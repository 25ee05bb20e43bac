// SECDED (72,64) decoder and corrector for data words, with poison detection.
module slc_ecc_data_dec
  import slc_ecc_pkg::*;
(
  input  logic [DATA_K+DATA_R-1:0] word_i,
  output logic [DATA_K-1:0]        data_o,
  output logic [DATA_R-1:0]        syndrome_o,
  output logic                     ce_o,      // corrected single-bit error
  output logic                     ue_o,      // uncorrectable, not the poison pattern
  output logic                     poison_o   // poisoned or uncorrectable
);

  logic [DATA_K-1:0] data;
  logic [DATA_R-1:0] syndrome;
  logic [DATA_K-1:0] flip;
  logic              check_bit_error;
  logic              poison_mark;

  assign data     = word_i[DATA_K-1:0];
  assign syndrome = data_check(data) ^ word_i[DATA_K+DATA_R-1:DATA_K];

  always_comb begin
    for (int unsigned index = 0; index < DATA_K; index++) begin
      flip[index] = (syndrome == DATA_H[index]);
    end
  end

  assign check_bit_error = ($countones(syndrome) == 1);
  assign poison_mark     = (syndrome == DATA_POISON_MASK);

  assign data_o     = data ^ flip;
  assign syndrome_o = syndrome;
  assign ce_o       = (|flip) || check_bit_error;
  assign ue_o       = (syndrome != '0) && !(|flip) && !check_bit_error && !poison_mark;
  assign poison_o   = (syndrome != '0) && !(|flip) && !check_bit_error;

endmodule
