// Extended Hamming encoder, data in the low bits, check bits and overall parity above.
module rgv_lks_secded_enc #(
    parameter integer DATA_W = 32
) (
    input  wire [DATA_W-1:0] data_i,
    output wire [DATA_W+6:0] word_o   // {parity, c5..c0, data}
);

  localparam integer HAMMING_W = 6;
  localparam integer LAST_POSITION = DATA_W + HAMMING_W;

  // DATA BITS UNDER ONE CHECK BIT
  // Codeword positions count from 1, check bits take the powers of two and
  // data bits fill the rest in order.
  function automatic [DATA_W-1:0] check_mask;
    input integer check;
    integer position;
    integer data_index;
    begin
      check_mask = {DATA_W{1'b0}};
      data_index = 0;
      for (position = 1; position <= LAST_POSITION; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          check_mask[data_index] = ((position >> check) & 1) != 0;
          data_index = data_index + 1;
        end
      end
    end
  endfunction

  wire [HAMMING_W-1:0] check_bits;

  genvar check;
  generate
    for (check = 0; check < HAMMING_W; check = check + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = check_mask(check);
      assign check_bits[check] = ^(data_i & MASK);
    end
  endgenerate

  assign word_o = {^{check_bits, data_i}, check_bits, data_i};

endmodule
