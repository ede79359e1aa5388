// Read-modify-write port of the register file: old-word capture and check, merge, encode and chain register.
module rgv_vrf_wport #(
    parameter integer NUNIT   = 5,
    parameter integer NWR     = 2,
    parameter integer LANES   = 4,
    parameter integer LANE_W  = 32,
    parameter integer CHECK_W = 7,
    parameter integer UNIT_W  = 3
) (
    input wire clk_i,
    input wire rst_ni,

    // old-word read, one cycle before the write
    input wire                                  old_en_i,
    input wire [    LANES*(LANE_W+CHECK_W)-1:0] old_word_i,
    input wire [                       NWR-1:0] bypass_hit_i,
    input wire [          NWR*LANES*LANE_W-1:0] bypass_data_i,
    input wire [NWR*LANES*(LANE_W+CHECK_W)-1:0] bypass_word_i,

    // write cycle
    input wire wr_valid_i,
    input wire [UNIT_W-1:0] wr_unit_i,
    input wire [NUNIT*LANES*LANE_W-1:0] wb_data_i,
    input wire [NUNIT*LANES*LANE_W-1:0] wb_bmask_i,
    input wire clear_i,
    input wire scrub_i,
    input wire [LANES*LANE_W-1:0] scrub_data_i,
    output reg [LANES*LANE_W-1:0] merged_o,
    output wire [LANES*(LANE_W+CHECK_W)-1:0] word_o,
    output wire [LANES*LANE_W-1:0] chain_o,
    output wire [LANES*(LANE_W+CHECK_W)-1:0] old_raw_o,

    // uncorrectable old lanes of a write that needs its old word
    output wire [LANES-1:0] fail_o,

    // an uncorrectable old lane, whatever the write mask
    output wire old_bad_o
);

  localparam integer EG_W = LANES * LANE_W;
  localparam integer WORD_W = LANE_W + CHECK_W;
  localparam integer RAW_W = LANES * WORD_W;

  // OLD WORD, CORRECTED
  wire [EG_W-1:0] old_fixed;
  wire [LANES-1:0] old_double;

  // Single errors need nothing beyond the correction, and the syndrome is
  // only read through the flags.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES*CHECK_W-1:0] old_syndrome;
  wire [LANES-1:0] old_single;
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
  // The bypassed value is freshly encoded, so it carries no error.
  reg [EG_W-1:0] old_d;
  reg [RAW_W-1:0] old_raw_d;
  reg [LANES-1:0] old_double_d;
  reg bypass_found;
  integer bypass_port;

  always @* begin
    old_d = old_fixed;
    old_raw_d = old_word_i;
    old_double_d = old_double;
    bypass_found = 1'b0;
    for (bypass_port = 0; bypass_port < NWR; bypass_port = bypass_port + 1) begin
      if (bypass_hit_i[bypass_port] && !bypass_found) begin
        bypass_found = 1'b1;
        old_d = bypass_data_i[bypass_port*EG_W+:EG_W];
        old_raw_d = bypass_word_i[bypass_port*RAW_W+:RAW_W];
        old_double_d = {LANES{1'b0}};
      end
    end
  end

  reg [ EG_W-1:0] old_q;
  reg [RAW_W-1:0] old_raw_q;
  reg [LANES-1:0] old_double_q;

  always @(posedge clk_i) begin
    if (old_en_i) begin
      old_q <= old_d;
      old_raw_q <= old_raw_d;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) old_double_q <= {LANES{1'b0}};
    else old_double_q <= old_en_i ? old_double_d : {LANES{1'b0}};
  end

  assign old_raw_o = old_raw_q;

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
    if (scrub_i) merged_o = scrub_data_i;
    else merged_o = (unit_data & unit_mask) | (old_q & ~unit_mask);
  end

  // UNCORRECTABLE OLD WORD
  // A write with every bit enabled does not need its old word, which then
  // only goes to the undo log.
  wire needs_old = !(&unit_mask);

  assign fail_o = {LANES{wr_valid_i && needs_old}} & old_double_q;
  assign old_bad_o = |old_double_q;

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
    if (wr_valid_i || scrub_i) chain_q <= merged_o;
  end

  assign chain_o = chain_q;

endmodule
