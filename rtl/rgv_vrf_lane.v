// One 32-bit lane slice of the register file, held in flip-flops, one register per word.
module rgv_vrf_lane #(
    parameter integer NRD    = 3,
    parameter integer NWR    = 2,
    parameter integer NEG    = 128,
    parameter integer WORD_W = 39
) (
    input  wire                  clk_i,
    input  wire [   NRD*NEG-1:0] rd_sel_i,    // one-hot per operand read port
    output reg  [NRD*WORD_W-1:0] rd_word_o,
    input  wire [   NWR*NEG-1:0] old_sel_i,   // one-hot per write port, old-word read
    output reg  [NWR*WORD_W-1:0] old_word_o,
    input  wire [   NWR*NEG-1:0] wr_sel_i,    // one-hot per write port
    input  wire [NWR*WORD_W-1:0] wr_word_i
);

  wire [NEG*WORD_W-1:0] words;

  // WORDS
  // Two ports never write one word in the same cycle. Should it happen, the
  // higher port wins.
  genvar address;
  generate
    for (address = 0; address < NEG; address = address + 1) begin : g_word
      reg     [WORD_W-1:0] word_q;
      integer              port;

      always @(posedge clk_i) begin
        for (port = 0; port < NWR; port = port + 1) begin
          if (wr_sel_i[port*NEG+address]) word_q <= wr_word_i[port*WORD_W+:WORD_W];
        end
      end

      assign words[address*WORD_W+:WORD_W] = word_q;
    end
  endgenerate

  // OPERAND READS
  integer rd_port;
  integer rd_address;

  always @* begin
    rd_word_o = {NRD * WORD_W{1'b0}};
    for (rd_port = 0; rd_port < NRD; rd_port = rd_port + 1) begin
      for (rd_address = 0; rd_address < NEG; rd_address = rd_address + 1) begin
        rd_word_o[rd_port*WORD_W+:WORD_W] = rd_word_o[rd_port*WORD_W+:WORD_W]
            | ({WORD_W{rd_sel_i[rd_port*NEG+rd_address]}} & words[rd_address*WORD_W+:WORD_W]);
      end
    end
  end

  // OLD-WORD READS
  integer old_port;
  integer old_address;

  always @* begin
    old_word_o = {NWR * WORD_W{1'b0}};
    for (old_port = 0; old_port < NWR; old_port = old_port + 1) begin
      for (old_address = 0; old_address < NEG; old_address = old_address + 1) begin
        old_word_o[old_port*WORD_W+:WORD_W] = old_word_o[old_port*WORD_W+:WORD_W]
            | ({WORD_W{old_sel_i[old_port*NEG+old_address]}} & words[old_address*WORD_W+:WORD_W]);
      end
    end
  end

endmodule
