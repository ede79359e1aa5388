// Test wrapper joining one check-bit encoder and one decoder.
module tb_secded (
    input  wire [31:0] data_i,
    output wire [38:0] enc_word_o,
    input  wire [38:0] dec_word_i,
    output wire [ 6:0] dec_syndrome_o,
    output wire        dec_single_o,
    output wire        dec_double_o,
    output wire [31:0] dec_data_o
);

  rgv_secded_enc u_enc (
      .data_i(data_i),
      .word_o(enc_word_o)
  );

  rgv_secded_dec u_dec (
      .word_i    (dec_word_i),
      .syndrome_o(dec_syndrome_o),
      .single_o  (dec_single_o),
      .double_o  (dec_double_o),
      .data_o    (dec_data_o)
  );

endmodule
