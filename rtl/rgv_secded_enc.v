// Extended Hamming check bits for one register-file word.
module rgv_secded_enc #(
    parameter integer DATA_W  = 32,
    parameter integer CHECK_W = 7
) (
    input  wire [        DATA_W-1:0] data_i,
    output wire [DATA_W+CHECK_W-1:0] word_o
);

  localparam integer HAM_W = CHECK_W - 1;  // check bits c0 to c5, beside overall parity
  localparam integer LAST_POSITION = DATA_W + HAM_W;

  // DATA BITS COVERED BY ONE CHECK BIT
  // Check bits sit at the power-of-two positions and data bits fill the
  // others in increasing order, counting positions from 1.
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

  wire [HAM_W-1:0] hamming;

  genvar check;
  generate
    for (check = 0; check < HAM_W; check = check + 1) begin : g_check
      localparam [DATA_W-1:0] COVER = covered_data(check);
      assign hamming[check] = ^(data_i & COVER);
    end
  endgenerate

  assign word_o = {^{hamming, data_i}, hamming, data_i};

endmodule
