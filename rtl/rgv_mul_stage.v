// Multiply staging: decode of the staged instruction and its first and second micro-op requests.
`include "rgv_widths.vh"

module rgv_mul_stage #(
    parameter integer REQ_W = 3 + 3 + 3 * `RGV_EGA_W + 1 + `RGV_EGA_W
) (
    input  wire                     clk_i,
    input  wire                     rst_ni,
    input  wire                     flush_i,
    input  wire                     ds_valid_i,
    // staging
    input  wire                     st_valid_i,
    input  wire [    `RGV_OP_W-1:0] st_op_i,
    input  wire                     st_masked_i,
    input  wire [  `RGV_OPND_W-1:0] st_opnd_i,
    input  wire [   `RGV_REG_W-1:0] st_vd_i,
    input  wire [   `RGV_REG_W-1:0] st_vs1_i,
    input  wire [   `RGV_REG_W-1:0] st_vs2_i,
    input  wire [    `RGV_XLEN-1:0] st_scalar_i,
    input  wire [   `RGV_SEW_W-1:0] st_sew_i,
    input  wire [    `RGV_VL_W-1:0] st_vl_i,
    input  wire [`RGV_VSTART_W-1:0] st_vstart_i,
    input  wire [  `RGV_VXRM_W-1:0] st_vxrm_i,
    input  wire [   `RGV_CHK_W-1:0] st_chk_i,
    // staged instruction, first and second micro-ops
    output wire [   `RGV_REG_W-1:0] stg_vd_o,
    output wire [   `RGV_REG_W-1:0] stg_vs1_o,
    output wire [   `RGV_REG_W-1:0] stg_vs2_o,
    output wire [              1:0] stg_sew_o,
    output wire [    `RGV_VL_W-1:0] stg_vl_o,
    output wire [`RGV_VSTART_W-1:0] stg_vstart_o,
    output wire [              1:0] stg_vxrm_o,
    output wire [              3:0] stg_chk_o,
    output wire                     stg_masked_o,
    output wire                     stg_wide_o,
    output wire                     stg_acc_o,
    output wire                     stg_a_signed_o,
    output wire                     stg_b_signed_o,
    output wire                     stg_high_o,
    output wire                     stg_sub_o,
    output wire                     stg_smul_o,
    output wire                     stg_vx_o,
    output wire [              1:0] stg_eew_o,
    output wire                     stg_work_o,
    output wire [   `RGV_GEG_W-1:0] stg_first_eg_o,
    output wire [   `RGV_GEG_W-1:0] stg_last_eg_o,
    output wire [    `RGV_XLEN-1:0] stg_scalar_rep_o,
    output wire [        REQ_W-1:0] stg_request_o,
    output wire [   `RGV_GEG_W-1:0] second_eg_o,
    output wire [        REQ_W-1:0] second_request_o
);

  `include "rgv_defines.vh"

  localparam integer REG_W = RGV_REG_W;
  localparam integer VL_W = RGV_VL_W;
  localparam integer VSTART_W = RGV_VSTART_W;
  localparam integer XLEN = RGV_XLEN;
  localparam integer GEG_W = RGV_GEG_W;  // element group within an LMUL 8 group

  // STAGING DECODE
  wire st_wide = (st_op_i == RGV_MUL_WMUL) | (st_op_i == RGV_MUL_WMULU) | (st_op_i == RGV_MUL_WMULSU);
  wire st_acc = (st_op_i == RGV_MUL_MACC) | (st_op_i == RGV_MUL_NMSAC);
  wire st_a_signed = (st_op_i == RGV_MUL_MULH) | (st_op_i == RGV_MUL_MULHSU) |
      (st_op_i == RGV_MUL_WMUL) | (st_op_i == RGV_MUL_WMULSU) | (st_op_i == RGV_MUL_SMUL);
  wire st_b_signed = (st_op_i == RGV_MUL_MULH) | (st_op_i == RGV_MUL_WMUL) | (st_op_i == RGV_MUL_SMUL);
  wire st_high = (st_op_i == RGV_MUL_MULH) | (st_op_i == RGV_MUL_MULHU) | (st_op_i == RGV_MUL_MULHSU);
  wire st_sub = (st_op_i == RGV_MUL_NMSAC);
  wire st_smul = (st_op_i == RGV_MUL_SMUL);
  wire st_vx = (st_opnd_i == RGV_OPND_VX);
  wire [1:0] st_sew_wide = st_sew_i + 2'd1;
  wire [1:0] st_eew = st_wide ? st_sew_wide : st_sew_i;
  wire st_work = (st_vl_i != {VL_W{1'b0}}) & ({1'b0, st_vstart_i} < st_vl_i);
  // The low bits of vl-1 pick an element inside the last element group.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VL_W-1:0] st_vl_last = st_vl_i - {{(VL_W - 1) {1'b0}}, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */

  // element groups of the body at a destination EEW
  /* verilator lint_off UNUSEDSIGNAL */
  function [2*GEG_W-1:0] body_egs;
    input [1:0] eew;
    input [VSTART_W-1:0] vstart;
    input [VL_W-1:0] vl_last;
    begin
      case (eew)
        RGV_SEW_8: body_egs = {vstart[8:4], vl_last[8:4]};
        RGV_SEW_16: body_egs = {vstart[7:3], vl_last[7:3]};
        default: body_egs = {vstart[6:2], vl_last[6:2]};
      endcase
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The operation decodes late on the port path, so the first micro-op is built for
  // both destination widths from the early fields and the operation only selects one.
  wire [GEG_W-1:0] st_first_eg_same;
  wire [GEG_W-1:0] st_last_eg_same;
  wire [GEG_W-1:0] st_first_eg_wide;
  wire [GEG_W-1:0] st_last_eg_wide;

  assign {st_first_eg_same, st_last_eg_same} = body_egs(st_sew_i, st_vstart_i, st_vl_last);
  assign {st_first_eg_wide, st_last_eg_wide} = body_egs(st_sew_wide, st_vstart_i, st_vl_last);

  wire [GEG_W-1:0] st_first_eg = st_wide ? st_first_eg_wide : st_first_eg_same;
  wire [GEG_W-1:0] st_last_eg = st_wide ? st_last_eg_wide : st_last_eg_same;
  wire [REQ_W-1:0] st_request_same;
  wire [REQ_W-1:0] st_request_wide;

  rgv_mul_req u_first_same (
      .eg_i(st_first_eg_same),
      .mload_i(st_masked_i),
      .eew_i(st_sew_i),
      .wide_i(1'b0),
      .acc_i(st_acc),
      .vx_i(st_vx),
      .chk_i(st_chk_i),
      .vs2_i(st_vs2_i),
      .vs1_i(st_vs1_i),
      .vd_i(st_vd_i),
      .request_o(st_request_same)
  );

  rgv_mul_req u_first_wide (
      .eg_i(st_first_eg_wide),
      .mload_i(st_masked_i),
      .eew_i(st_sew_wide),
      .wide_i(1'b1),
      .acc_i(st_acc),
      .vx_i(st_vx),
      .chk_i(st_chk_i),
      .vs2_i(st_vs2_i),
      .vs1_i(st_vs1_i),
      .vd_i(st_vd_i),
      .request_o(st_request_wide)
  );

  reg [XLEN-1:0] st_scalar_rep;

  always @(*) begin
    case (st_sew_i)
      RGV_SEW_8: st_scalar_rep = {4{st_scalar_i[7:0]}};
      RGV_SEW_16: st_scalar_rep = {2{st_scalar_i[15:0]}};
      default: st_scalar_rep = st_scalar_i;
    endcase
  end

  // STAGED INSTRUCTION AND FIRST MICRO-OP
  reg [REG_W-1:0] stg_vd_q;
  reg [REG_W-1:0] stg_vs1_q;
  reg [REG_W-1:0] stg_vs2_q;
  reg [1:0] stg_sew_q;
  reg [VL_W-1:0] stg_vl_q;
  reg [VSTART_W-1:0] stg_vstart_q;
  reg [1:0] stg_vxrm_q;
  reg [3:0] stg_chk_q;
  reg stg_masked_q;
  reg stg_wide_q;
  reg stg_acc_q;
  reg stg_a_signed_q;
  reg stg_b_signed_q;
  reg stg_high_q;
  reg stg_sub_q;
  reg stg_smul_q;
  reg stg_vx_q;
  reg [1:0] stg_eew_q;
  reg stg_work_q;
  reg [GEG_W-1:0] stg_first_eg_q;
  reg [GEG_W-1:0] stg_last_eg_q;
  reg [XLEN-1:0] stg_scalar_rep_q;
  reg [REQ_W-1:0] stg_request_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_vd_q <= {REG_W{1'b0}};
      stg_vs1_q <= {REG_W{1'b0}};
      stg_vs2_q <= {REG_W{1'b0}};
      stg_sew_q <= RGV_SEW_8;
      stg_vl_q <= {VL_W{1'b0}};
      stg_vstart_q <= {VSTART_W{1'b0}};
      stg_vxrm_q <= RGV_VXRM_RNU;
      stg_chk_q <= 4'd0;
      stg_masked_q <= 1'b0;
      stg_wide_q <= 1'b0;
      stg_acc_q <= 1'b0;
      stg_a_signed_q <= 1'b0;
      stg_b_signed_q <= 1'b0;
      stg_high_q <= 1'b0;
      stg_sub_q <= 1'b0;
      stg_smul_q <= 1'b0;
      stg_vx_q <= 1'b0;
      stg_eew_q <= RGV_SEW_8;
      stg_first_eg_q <= {GEG_W{1'b0}};
      stg_last_eg_q <= {GEG_W{1'b0}};
      stg_scalar_rep_q <= {XLEN{1'b0}};
      stg_request_q <= {REQ_W{1'b0}};
    end else if (st_valid_i) begin
      stg_vd_q <= st_vd_i;
      stg_vs1_q <= st_vs1_i;
      stg_vs2_q <= st_vs2_i;
      stg_sew_q <= st_sew_i;
      stg_vl_q <= st_vl_i;
      stg_vstart_q <= st_vstart_i;
      stg_vxrm_q <= st_vxrm_i;
      stg_chk_q <= st_chk_i;
      stg_masked_q <= st_masked_i;
      stg_wide_q <= st_wide;
      stg_acc_q <= st_acc;
      stg_a_signed_q <= st_a_signed;
      stg_b_signed_q <= st_b_signed;
      stg_high_q <= st_high;
      stg_sub_q <= st_sub;
      stg_smul_q <= st_smul;
      stg_vx_q <= st_vx;
      stg_eew_q <= st_eew;
      stg_first_eg_q <= st_first_eg;
      stg_last_eg_q <= st_last_eg;
      stg_scalar_rep_q <= st_scalar_rep;
      stg_request_q <= st_wide ? st_request_wide : st_request_same;
    end
  end

  // STAGED WORK
  // The staged micro-op is dropped once dispatched or flushed, so an idle unit
  // requests nothing until the next instruction is staged.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_work_q <= 1'b0;
    end else if (flush_i) begin
      stg_work_q <= 1'b0;
    end else if (st_valid_i) begin
      stg_work_q <= st_work;
    end else if (ds_valid_i) begin
      stg_work_q <= 1'b0;
    end
  end

  // SECOND MICRO-OP AFTER A FIRST GRANTED AT DISPATCH
  wire [GEG_W-1:0] second_eg = stg_masked_q ? stg_first_eg_q : stg_first_eg_q + 5'd1;
  wire [REQ_W-1:0] second_request;

  rgv_mul_req u_second (
      .eg_i(second_eg),
      .mload_i(1'b0),
      .eew_i(stg_eew_q),
      .wide_i(stg_wide_q),
      .acc_i(stg_acc_q),
      .vx_i(stg_vx_q),
      .chk_i(stg_chk_q),
      .vs2_i(stg_vs2_q),
      .vs1_i(stg_vs1_q),
      .vd_i(stg_vd_q),
      .request_o(second_request)
  );

  // OUTPUTS
  assign stg_vd_o = stg_vd_q;
  assign stg_vs1_o = stg_vs1_q;
  assign stg_vs2_o = stg_vs2_q;
  assign stg_sew_o = stg_sew_q;
  assign stg_vl_o = stg_vl_q;
  assign stg_vstart_o = stg_vstart_q;
  assign stg_vxrm_o = stg_vxrm_q;
  assign stg_chk_o = stg_chk_q;
  assign stg_masked_o = stg_masked_q;
  assign stg_wide_o = stg_wide_q;
  assign stg_acc_o = stg_acc_q;
  assign stg_a_signed_o = stg_a_signed_q;
  assign stg_b_signed_o = stg_b_signed_q;
  assign stg_high_o = stg_high_q;
  assign stg_sub_o = stg_sub_q;
  assign stg_smul_o = stg_smul_q;
  assign stg_vx_o = stg_vx_q;
  assign stg_eew_o = stg_eew_q;
  assign stg_work_o = stg_work_q;
  assign stg_first_eg_o = stg_first_eg_q;
  assign stg_last_eg_o = stg_last_eg_q;
  assign stg_scalar_rep_o = stg_scalar_rep_q;
  assign stg_request_o = stg_request_q;
  assign second_eg_o = second_eg;
  assign second_request_o = second_request;

endmodule
