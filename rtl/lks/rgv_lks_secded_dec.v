// Extended Hamming decoder: corrected data, single-error and double-error flags.
module rgv_lks_secded_dec #(
    parameter integer DATA_W = 32
) (
    input  wire [DATA_W+6:0] word_i,    // {parity, c5..c0, data}
    output wire [DATA_W-1:0] data_o,
    output wire              single_o,  // one flipped bit, corrected in data_o
    output wire              double_o   // uncorrectable
);

  // The corrected check bits are left for synthesis to remove.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W+6:0] word;
  /* verilator lint_on UNUSEDSIGNAL */

  rgv_lks_secded_fix #(
      .DATA_W(DATA_W)
  ) u_fix (
      .word_i  (word_i),
      .word_o  (word),
      .single_o(single_o),
      .double_o(double_o)
  );

  assign data_o = word[DATA_W-1:0];

endmodule
