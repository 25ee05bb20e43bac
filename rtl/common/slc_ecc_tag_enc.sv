// SECDED (36,29) encoder for tag entries.
module slc_ecc_tag_enc
  import slc_ecc_pkg::*;
(
  input  logic [TAG_K-1:0]       data_i,
  output logic [TAG_K+TAG_R-1:0] word_o
);

  assign word_o = {tag_check(data_i), data_i};

endmodule
