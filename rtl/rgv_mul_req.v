// Multiply request fields of one micro-op: reads, check bits and write address.
`include "rgv_widths.vh"

module rgv_mul_req #(
    parameter integer REQ_W = 3 + 3 + 3 * `RGV_EGA_W + 1 + `RGV_EGA_W
) (
    input  wire [`RGV_GEG_W-1:0] eg_i,
    input  wire                  mload_i,
    input  wire [           1:0] eew_i,
    input  wire                  wide_i,
    input  wire                  acc_i,
    input  wire                  vx_i,
    input  wire [           3:0] chk_i,
    input  wire [`RGV_REG_W-1:0] vs2_i,
    input  wire [`RGV_REG_W-1:0] vs1_i,
    input  wire [`RGV_REG_W-1:0] vd_i,
    output reg  [     REQ_W-1:0] request_o
);

  `include "rgv_defines.vh"

  localparam integer EGA_W = RGV_EGA_W;
  localparam integer GEG_W = RGV_GEG_W;  // element group within an LMUL 8 group
  localparam integer MEG_W = 2;  // element group of v0

  reg [GEG_W-1:0] src_eg;
  reg [EGA_W-1:0] vd_addr;
  reg [EGA_W-1:0] slot0_addr;
  reg [2:0] rd_en;
  reg [2:0] rd_chk;
  reg [MEG_W-1:0] mask_eg;

  always @(*) begin
    src_eg = wide_i ? {1'b0, eg_i[GEG_W-1:1]} : eg_i;
    vd_addr = {vd_i, 2'b00} + {2'b00, eg_i};
    mask_eg = (eew_i == RGV_SEW_8) ? eg_i[4:3] : (eew_i == RGV_SEW_16) ? {1'b0, eg_i[4]} : 2'd0;
    slot0_addr = mload_i ? {{(EGA_W - MEG_W) {1'b0}}, mask_eg} : {vs2_i, 2'b00} + {2'b00, src_eg};
    rd_en = mload_i ? 3'b001 : {acc_i, ~vx_i, 1'b1};
    rd_chk = (mload_i ? {2'b00, chk_i[RGV_CHK_V0]} : {chk_i[RGV_CHK_VD], chk_i[RGV_CHK_VS1], chk_i[RGV_CHK_VS2]}) & rd_en;
    request_o = {rd_en, rd_chk, vd_addr, {vs1_i, 2'b00} + {2'b00, src_eg}, slot0_addr, ~mload_i, vd_addr};
  end

endmodule
