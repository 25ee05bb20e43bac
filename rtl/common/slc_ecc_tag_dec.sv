// SECDED (36,29) decoder and corrector for tag entries.
module slc_ecc_tag_dec
  import slc_ecc_pkg::*;
(
  input  logic [TAG_K+TAG_R-1:0] word_i,
  output logic [TAG_K-1:0]       data_o,
  output logic [TAG_R-1:0]       syndrome_o,
  output logic                   ce_o,  // corrected single-bit error
  output logic                   ue_o   // uncorrectable
);

  logic [TAG_K-1:0] data;
  logic [TAG_R-1:0] syndrome;
  logic [TAG_K-1:0] flip;
  logic             check_bit_error;

  assign data     = word_i[TAG_K-1:0];
  assign syndrome = tag_check(data) ^ word_i[TAG_K+TAG_R-1:TAG_K];

  always_comb begin
    for (int unsigned index = 0; index < TAG_K; index++) begin
      flip[index] = (syndrome == TAG_H[index]);
    end
  end

  assign check_bit_error = ($countones(syndrome) == 1);

  assign data_o     = data ^ flip;
  assign syndrome_o = syndrome;
  assign ce_o       = (|flip) || check_bit_error;
  assign ue_o       = (syndrome != '0) && !(|flip) && !check_bit_error;

endmodule
