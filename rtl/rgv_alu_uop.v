// ALU micro-op fields: reads, write and element range of one sequencer state.
`include "rgv_widths.vh"

module rgv_alu_uop #(
    parameter integer ELEMS_W = 16,                // most elements in one micro-op
    parameter integer BASE_W  = 9,
    parameter integer END_W   = `RGV_VSTART_W + 1
) (
    // instruction
    input  wire                       widen_i,
    input  wire                       narrow_i,
    input  wire                       cmp_i,
    input  wire                       merge_i,
    input  wire                       masked_i,
    input  wire                       vv_i,
    input  wire                       wide_vs2_i,
    input  wire [     `RGV_REG_W-1:0] vd_i,
    input  wire [     `RGV_REG_W-1:0] vs1_i,
    input  wire [     `RGV_REG_W-1:0] vs2_i,
    input  wire [     `RGV_SEW_W-1:0] sew_i,
    input  wire [     `RGV_CHK_W-1:0] chk_i,
    input  wire [  `RGV_VSTART_W-1:0] vstart_i,
    input  wire [      `RGV_VL_W-1:0] vl_i,
    input  wire [     `RGV_GEG_W-1:0] last_idx_i,
    // sequencer state
    input  wire [     `RGV_GEG_W-1:0] idx_i,
    input  wire                       half_i,
    input  wire                       loaded_i,
    input  wire [                1:0] group_i,
    // micro-op
    output wire                       mload_o,
    output wire                       last_o,
    output wire                       write_o,
    output wire [       `RGV_NRD-1:0] rd_en_o,
    output wire [`RGV_RD_ADDRS_W-1:0] rd_addr_o,
    output wire [       `RGV_NRD-1:0] rd_chk_o,
    output wire [     `RGV_EGA_W-1:0] wr_addr_o,
    output wire [         BASE_W-1:0] base_o,
    output wire [          END_W-1:0] end_o,
    output reg  [        ELEMS_W-1:0] body_o,
    output wire [                1:0] group_o
);

  `include "rgv_defines.vh"

  localparam integer IDX_W = RGV_GEG_W;
  localparam integer POS_W = 7;

  // The vd check bit is not used because the ALU never reads its destination.
  wire unused_chk = &{1'b0, chk_i[RGV_CHK_VD]};

  // ELEMENT RANGE
  wire [2:0] lg = 3'd4 - {1'b0, sew_i};
  wire [2:0] lg_dst = widen_i ? lg - 3'd1 : lg;
  wire [2:0] uop_lg = narrow_i ? lg - 3'd1 : lg_dst;
  wire [BASE_W-1:0] idx_wide = {{(BASE_W - IDX_W) {1'b0}}, idx_i};
  wire [BASE_W-1:0] half_wide = {{(BASE_W - 1) {1'b0}}, half_i};
  wire [BASE_W-1:0] base = narrow_i ? (idx_wide << lg) | (half_wide << uop_lg) : idx_wide << lg_dst;
  wire [BASE_W-1:0] count = {{(BASE_W - 1) {1'b0}}, 1'b1} << uop_lg;
  wire [1:0] group = base[BASE_W-1:POS_W];

  // KIND
  wire mload = masked_i && (!loaded_i || (group_i != group));
  wire last = (idx_i == last_idx_i) && (!narrow_i || half_i);
  wire mask_full = ((base[POS_W-1:0] | (count[POS_W-1:0] - 7'd1)) == 7'h7f);
  wire write = !mload && (narrow_i ? half_i : cmp_i ? (mask_full || last) : 1'b1);
  wire read_vs2 = mload || masked_i || !merge_i;
  wire read_vs1 = !mload && vv_i;

  // ADDRESSES
  reg [IDX_W-1:0] vs2_index;
  always @* begin
    if (narrow_i) vs2_index = {idx_i[IDX_W-2:0], half_i};
    else if (widen_i && !wide_vs2_i) vs2_index = idx_i >> 1;
    else vs2_index = idx_i;
  end
  wire [IDX_W-1:0] vs1_index = widen_i ? idx_i >> 1 : idx_i;

  wire [RGV_EGA_W-1:0] vs2_addr = {vs2_i, 2'b00} + {2'b00, vs2_index};
  wire [RGV_EGA_W-1:0] vs1_addr = {vs1_i, 2'b00} + {2'b00, vs1_index};
  wire [RGV_EGA_W-1:0] mask_addr = {5'd0, group};
  wire [RGV_EGA_W-1:0] vd_addr = cmp_i ? {vd_i, group} : {vd_i, 2'b00} + {2'b00, idx_i};

  assign mload_o = mload;
  assign last_o = last;
  assign write_o = write;
  assign rd_en_o = {1'b0, read_vs1, read_vs2};
  assign rd_addr_o = {
    {RGV_EGA_W{1'b0}},
    read_vs1 ? vs1_addr : {RGV_EGA_W{1'b0}},
    mload ? mask_addr : (read_vs2 ? vs2_addr : {RGV_EGA_W{1'b0}})
  };
  assign rd_chk_o = {
    1'b0,
    read_vs1 & chk_i[RGV_CHK_VS1],
    mload ? chk_i[RGV_CHK_V0] : (read_vs2 & chk_i[RGV_CHK_VS2])
  };
  assign wr_addr_o = write ? vd_addr : {RGV_EGA_W{1'b0}};
  assign base_o = base;
  assign end_o = cmp_i ? {{1'b0, group} + 3'd1, 7'd0}
                       : ({{(END_W - IDX_W) {1'b0}}, idx_i} + 10'd1) << lg_dst;
  assign group_o = group;

  // BODY ELEMENTS, BEFORE MASKING
  wire signed [BASE_W+1:0] body_lo = $signed({2'b00, vstart_i}) - $signed({2'b00, base});
  wire signed [BASE_W+1:0] body_hi = $signed({1'b0, vl_i}) - $signed({2'b00, base});
  integer j;
  always @* begin
    for (j = 0; j < ELEMS_W; j = j + 1) begin
      body_o[j] = ($signed(j[BASE_W+1:0]) >= body_lo) && ($signed(j[BASE_W+1:0]) < body_hi) &&
          (j[BASE_W-1:0] < count);
    end
  end

endmodule
