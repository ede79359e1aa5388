// Extended Hamming correction in place: the stored word with one flipped bit put right, and the error flags.
module rgv_lks_secded_fix #(
    parameter integer DATA_W = 32
) (
    input  wire [DATA_W+6:0] word_i,    // {parity, c5..c0, data}
    output wire [DATA_W+6:0] word_o,    // corrected, check bits included
    output wire              single_o,  // one flipped bit, corrected in word_o
    output wire              double_o   // uncorrectable
);

  localparam integer HAMMING_W = 6;
  localparam integer LAST_POSITION = DATA_W + HAMMING_W;
  localparam [HAMMING_W-1:0] LAST = LAST_POSITION[HAMMING_W-1:0];

  // DATA BITS UNDER ONE CHECK BIT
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

  // CODEWORD POSITION OF A DATA BIT
  function automatic integer data_position;
    input integer wanted;
    integer position;
    integer data_index;
    begin
      data_position = 0;
      data_index = 0;
      for (position = 1; position <= LAST_POSITION; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (data_index == wanted) data_position = position;
          data_index = data_index + 1;
        end
      end
    end
  endfunction

  // SYNDROME
  wire [HAMMING_W-1:0] syndrome;
  wire parity_error = ^word_i;

  genvar check;
  generate
    for (check = 0; check < HAMMING_W; check = check + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = check_mask(check);
      assign syndrome[check] = word_i[DATA_W+check] ^ (^(word_i[DATA_W-1:0] & MASK));
    end
  endgenerate

  // CLASSIFICATION
  // Odd parity with a syndrome beyond the last position cannot come from one
  // flipped bit, so it is reported as uncorrectable.
  wire in_range = syndrome <= LAST;

  assign single_o = parity_error && in_range;
  assign double_o = (!parity_error && syndrome != {HAMMING_W{1'b0}}) || (parity_error && !in_range);

  // CORRECTION
  // The syndrome names the flipped position, so the word is mended by
  // inverting that one bit instead of encoding the corrected data again.
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_fix
      localparam integer POSITION = data_position(bit_index);
      localparam [HAMMING_W-1:0] CODE = POSITION[HAMMING_W-1:0];
      assign word_o[bit_index] = word_i[bit_index] ^ (parity_error && syndrome == CODE);
    end

    for (check = 0; check < HAMMING_W; check = check + 1) begin : g_fix_check
      localparam [HAMMING_W-1:0] CODE = 1 << check;
      assign word_o[DATA_W+check] = word_i[DATA_W+check] ^ (parity_error && syndrome == CODE);
    end
  endgenerate

  assign word_o[DATA_W+HAMMING_W] = word_i[DATA_W+HAMMING_W] ^ (parity_error && syndrome == {HAMMING_W{1'b0}});

endmodule
