// Read-modify-write port of the register file: old-word capture, merge, encode and chain register.
module rgv_vrf_wport #(
    parameter integer NUNIT  = 5,
    parameter integer NWR    = 2,
    parameter integer LANES  = 4,
    parameter integer LANE_W = 32,
    parameter integer CHECK_W = 7,
    parameter integer UNIT_W = 3
) (
    input wire clk_i,

    // old-word read, one cycle before the write
    input wire                              old_en_i,
    input wire [LANES*(LANE_W+CHECK_W)-1:0] old_word_i,
    input wire [                   NWR-1:0] bypass_hit_i,
    input wire [      NWR*LANES*LANE_W-1:0] bypass_data_i,

    // write cycle
    input  wire                              wr_valid_i,
    input  wire [                UNIT_W-1:0] wr_unit_i,
    input  wire [    NUNIT*LANES*LANE_W-1:0] wb_data_i,
    input  wire [    NUNIT*LANES*LANE_W-1:0] wb_bmask_i,
    input  wire                              clear_i,
    output reg  [          LANES*LANE_W-1:0] merged_o,
    output wire [LANES*(LANE_W+CHECK_W)-1:0] word_o,
    output wire [          LANES*LANE_W-1:0] chain_o
);

  localparam integer EG_W = LANES * LANE_W;
  localparam integer WORD_W = LANE_W + CHECK_W;

  // OLD WORD, CORRECTED
  wire [EG_W-1:0] old_fixed;

  // The old-word error flags belong to the scrub and trap logic, which is not
  // built yet, so they are left unconnected here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES*CHECK_W-1:0] old_syndrome;
  wire [LANES-1:0] old_single;
  wire [LANES-1:0] old_double;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_old
      rgv_secded_dec #(
          .DATA_W (LANE_W),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .word_i    (old_word_i[lane*WORD_W+:WORD_W]),
          .syndrome_o(old_syndrome[lane*CHECK_W+:CHECK_W]),
          .single_o  (old_single[lane]),
          .double_o  (old_double[lane]),
          .data_o    (old_fixed[lane*LANE_W+:LANE_W])
      );
    end
  endgenerate

  // BYPASS FROM A WRITE TO THE SAME EG IN THIS CYCLE
  reg [EG_W-1:0] old_d;
  reg bypass_found;
  integer bypass_port;

  always @* begin
    old_d = old_fixed;
    bypass_found = 1'b0;
    for (bypass_port = 0; bypass_port < NWR; bypass_port = bypass_port + 1) begin
      if (bypass_hit_i[bypass_port] && !bypass_found) begin
        bypass_found = 1'b1;
        old_d = bypass_data_i[bypass_port*EG_W+:EG_W];
      end
    end
  end

  reg [EG_W-1:0] old_q;

  always @(posedge clk_i) begin
    if (old_en_i) old_q <= old_d;
  end

  // MERGE
  reg [EG_W-1:0] unit_data;
  reg [EG_W-1:0] unit_mask;
  integer unit;

  always @* begin
    unit_data = {EG_W{1'b0}};
    unit_mask = {EG_W{1'b0}};
    for (unit = 0; unit < NUNIT; unit = unit + 1) begin
      if (wr_unit_i == unit[UNIT_W-1:0]) begin
        unit_data = wb_data_i[unit*EG_W+:EG_W];
        unit_mask = wb_bmask_i[unit*EG_W+:EG_W];
      end
    end
    merged_o = (unit_data & unit_mask) | (old_q & ~unit_mask);
  end

  // ENCODE
  // The clear writes all-zero words, which are valid codewords.
  wire [LANES*WORD_W-1:0] encoded;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_enc
      rgv_secded_enc #(
          .DATA_W (LANE_W),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data_i(merged_o[lane*LANE_W+:LANE_W]),
          .word_o(encoded[lane*WORD_W+:WORD_W])
      );
    end
  endgenerate

  assign word_o = clear_i ? {LANES * WORD_W{1'b0}} : encoded;

  // CHAIN REGISTER
  reg [EG_W-1:0] chain_q;

  always @(posedge clk_i) begin
    if (wr_valid_i) chain_q <= merged_o;
  end

  assign chain_o = chain_q;

endmodule
