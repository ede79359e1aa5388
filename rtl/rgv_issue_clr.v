// Scoreboard clear mask of a dispatch: the EGs of the destination group that hold a body element.
`include "rgv_widths.vh"

module rgv_issue_clr (
    input  wire [   `RGV_REG_W-1:0] vd_i,
    input  wire                     body_i,
    input  wire [`RGV_VSTART_W-1:0] first_i,
    input  wire [`RGV_VSTART_W-1:0] last_i,
    output wire [     `RGV_NEG-1:0] clr_o,
    output wire [    `RGV_NREG-1:0] regs_o
);

  `include "rgv_defines.vh"

  localparam integer EGA_SUM_W = RGV_EGA_W + 2;  // base plus offset, no wrap

  wire [EGA_SUM_W-1:0] clr_low = {2'b00, vd_i, 2'b00} + first_i;
  wire [EGA_SUM_W-1:0] clr_high = {2'b00, vd_i, 2'b00} + last_i;
  wire [RGV_NEG-1:0] from_low = {RGV_NEG{1'b1}} << clr_low;
  wire [RGV_NEG-1:0] past_high = ({RGV_NEG{1'b1}} << clr_high) << 1;
  wire [RGV_NEG-1:0] clr = body_i ? (from_low & ~past_high) : {RGV_NEG{1'b0}};

  assign clr_o = clr;

  // Only registers that hold an EG the instruction writes take its tag. A register
  // it leaves alone keeps its older writer, which a same-unit successor may share.
  genvar reg_index;
  generate
    for (reg_index = 0; reg_index < RGV_NREG; reg_index = reg_index + 1) begin : g_reg
      assign regs_o[reg_index] = (clr[reg_index*RGV_EGS+:RGV_EGS] != {RGV_EGS{1'b0}});
    end
  endgenerate

endmodule
