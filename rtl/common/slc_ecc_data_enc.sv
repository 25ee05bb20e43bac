// SECDED (72,64) encoder for data words, with poison marking.
module slc_ecc_data_enc
  import slc_ecc_pkg::*;
(
  input  logic [DATA_K-1:0]        data_i,
  input  logic                     poison_i,
  output logic [DATA_K+DATA_R-1:0] word_o
);

  assign word_o = {data_check(data_i) ^ (poison_i ? DATA_POISON_MASK : '0), data_i};

endmodule
