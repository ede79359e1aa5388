// Extended Hamming syndrome, error flags and single-bit correction for one register-file word.
module rgv_secded_dec #(
    parameter integer DATA_W  = 32,
    parameter integer CHECK_W = 7
) (
    input  wire [DATA_W+CHECK_W-1:0] word_i,
    output wire [       CHECK_W-1:0] syndrome_o,  // {overall parity, Hamming syndrome}
    output wire                      single_o,
    output wire                      double_o,
    output wire [        DATA_W-1:0] data_o
);

  localparam integer HAM_W = CHECK_W - 1;
  localparam integer LAST_POSITION = DATA_W + HAM_W;
  localparam [HAM_W-1:0] LAST = LAST_POSITION[HAM_W-1:0];

  // CODEWORD POSITION OF A DATA BIT
  function automatic integer data_position;
    input integer data_index;
    integer position;
    integer index;
    begin
      data_position = 0;
      index = 0;
      for (position = 1; position <= LAST_POSITION; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (index == data_index) data_position = position;
          index = index + 1;
        end
      end
    end
  endfunction

  // DATA BITS COVERED BY ONE CHECK BIT
  function automatic [DATA_W-1:0] covered_data;
    input integer check;
    integer position;
    integer index;
    begin
      covered_data = {DATA_W{1'b0}};
      index = 0;
      for (position = 1; position <= LAST_POSITION; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (((position >> check) & 1) != 0) covered_data[index] = 1'b1;
          index = index + 1;
        end
      end
    end
  endfunction

  // SYNDROME
  wire [HAM_W-1:0] hamming_syndrome;
  wire             parity_error;
  wire             in_range;

  genvar check;
  generate
    for (check = 0; check < HAM_W; check = check + 1) begin : g_check
      localparam [DATA_W-1:0] COVER = covered_data(check);
      assign hamming_syndrome[check] = word_i[DATA_W+check] ^ (^(word_i[DATA_W-1:0] & COVER));
    end
  endgenerate

  assign parity_error = ^word_i;
  assign in_range = hamming_syndrome <= LAST;
  assign syndrome_o = {parity_error, hamming_syndrome};

  // CLASSIFICATION
  // An odd parity with a syndrome past the last position cannot come from
  // one flip, so it is reported as uncorrectable.
  assign single_o = parity_error & in_range;
  assign double_o = (~parity_error & (|hamming_syndrome)) | (parity_error & ~in_range);

  // CORRECTION
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_fix
      localparam integer POSITION = data_position(bit_index);
      localparam [HAM_W-1:0] POSITION_CODE = POSITION[HAM_W-1:0];
      assign data_o[bit_index] = word_i[bit_index] ^ (parity_error & (hamming_syndrome == POSITION_CODE));
    end
  endgenerate

endmodule
