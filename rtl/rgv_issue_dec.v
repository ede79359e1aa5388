// Dispatch-stage decode: register-group legality under the current vtype, register masks and scoreboard clear range.
`include "rgv_widths.vh"

module rgv_issue_dec (
    // predecoded instruction
    input wire masked_i,
    input wire [`RGV_REG_W-1:0] vd_i,
    input wire [`RGV_REG_W-1:0] vs1_i,
    input wire [`RGV_REG_W-1:0] vs2_i,
    input wire uses_vs1_i,
    input wire uses_vs2_i,
    input wire reads_vd_i,
    input wire writes_vd_i,
    input wire wide_d_i,
    input wire wide_vs2_i,
    input wire mask_d_i,
    input wire single_d_i,
    input wire single_vs1_i,
    input wire single_vs2_i,
    input wire red_i,
    input wire slideup_i,
    input wire mem_i,
    input wire [`RGV_MOP_W-1:0] mop_i,
    input wire [`RGV_EEW_W-1:0] eew_i,
    // vector state
    input wire vill_i,
    input wire [`RGV_SEW_W-1:0] sew_i,
    input wire [`RGV_LMUL_W-1:0] lmul_i,
    input wire [`RGV_VL_W-1:0] vl_i,
    input wire [`RGV_VSTART_W-1:0] vstart_i,
    input wire [`RGV_XLEN-1:0] offset_i,  // slide offset, the scalar operand
    // results
    output wire illegal_o,
    output wire [`RGV_NREG-1:0] dst_regs_o,
    output wire [`RGV_NREG-1:0] src_regs_o,
    output wire [`RGV_CHK_W-1:0] chk_o,
    output wire clr_body_o,  // the instruction writes a body element
    output wire [`RGV_VSTART_W-1:0] clr_first_o,  // EG within the destination group of the first one
    output wire [`RGV_VSTART_W-1:0] clr_last_o  // and of the last one
);

  `include "rgv_defines.vh"

  localparam integer EMUL_W = 3;

  // register group of 2^emul registers starting at base
  function [RGV_NREG-1:0] group_mask;
    input [RGV_REG_W-1:0] base;
    input [EMUL_W-1:0] emul;
    reg [RGV_NREG-1:0] size_mask;
    begin
      case (emul)
        3'd0: size_mask = 32'h0000_0001;
        3'd1: size_mask = 32'h0000_0003;
        3'd2: size_mask = 32'h0000_000F;
        default: size_mask = 32'h0000_00FF;
      endcase
      group_mask = size_mask << base;
    end
  endfunction

  // low bits of a group base that must be zero
  function misaligned;
    input [2:0] base_low;
    input [EMUL_W-1:0] emul;
    begin
      case (emul)
        3'd0: misaligned = 1'b0;
        3'd1: misaligned = base_low[0];
        3'd2: misaligned = (base_low[1:0] != 2'd0);
        default: misaligned = (base_low != 3'd0);
      endcase
    end
  endfunction

  wire masked = masked_i;
  wire [RGV_REG_W-1:0] vd = vd_i;
  wire [RGV_REG_W-1:0] vs1 = vs1_i;
  wire [RGV_REG_W-1:0] vs2 = vs2_i;
  wire indexed = mem_i && (mop_i == RGV_MOP_INDEXED);

  // EFFECTIVE LMUL AND EEW, AS LOG2
  // The memory EMUL runs from -2 to 5. A fractional EMUL takes one register, and
  // one above 8 is reserved.
  wire [3:0] mem_emul = {2'b00, eew_i} + {2'b00, lmul_i} - {2'b00, sew_i};
  wire mem_emul_frac = mem_emul[3];
  wire mem_emul_big = !mem_emul[3] && mem_emul[2];
  wire [EMUL_W-1:0] mem_emul_regs = mem_emul_frac ? 3'd0 : mem_emul[2:0];
  wire [EMUL_W-1:0] lmul_wide = {1'b0, lmul_i} + 3'd1;
  wire [2:0] sew_wide = {1'b0, sew_i} + 3'd1;

  wire [EMUL_W-1:0] emul_vd = (mask_d_i || single_d_i) ? 3'd0 :
                              wide_d_i ? lmul_wide :
                              (mem_i && !indexed) ? mem_emul_regs : {1'b0, lmul_i};
  wire [EMUL_W-1:0] emul_vs2 = single_vs2_i ? 3'd0 :
                               wide_vs2_i ? lmul_wide :
                               indexed ? mem_emul_regs : {1'b0, lmul_i};
  wire [EMUL_W-1:0] emul_vs1 = single_vs1_i ? 3'd0 : {1'b0, lmul_i};

  wire [2:0] eew_vd = wide_d_i ? sew_wide : (mem_i && !indexed) ? {1'b0, eew_i} : {1'b0, sew_i};
  wire [2:0] eew_vs2 = wide_vs2_i ? sew_wide : indexed ? {1'b0, eew_i} : {1'b0, sew_i};
  wire [2:0] eew_vs1 = {1'b0, sew_i};

  // REGISTER MASKS
  wire [RGV_NREG-1:0] group_vd = group_mask(vd, emul_vd);
  wire [RGV_NREG-1:0] group_vs1 = group_mask(vs1, emul_vs1);
  wire [RGV_NREG-1:0] group_vs2 = group_mask(vs2, emul_vs2);
  wire [RGV_NREG-1:0] dst_regs = writes_vd_i ? group_vd : {RGV_NREG{1'b0}};

  assign dst_regs_o = dst_regs;
  assign src_regs_o = (uses_vs2_i ? group_vs2 : {RGV_NREG{1'b0}}) |
                      (uses_vs1_i ? group_vs1 : {RGV_NREG{1'b0}}) |
                      (reads_vd_i ? group_vd : {RGV_NREG{1'b0}}) |
                      {{(RGV_NREG - 1) {1'b0}}, masked};

  assign chk_o[RGV_CHK_V0] = masked;
  assign chk_o[RGV_CHK_VD] = reads_vd_i;
  assign chk_o[RGV_CHK_VS1] = uses_vs1_i;
  assign chk_o[RGV_CHK_VS2] = uses_vs2_i;

  // WIDTH AND ALIGNMENT RULES
  wire widen_bad = (wide_d_i || wide_vs2_i) && ((sew_i == RGV_SEW_32) || (!red_i && (lmul_i == RGV_LMUL_8)));
  wire mem_bad = mem_i && mem_emul_big;
  wire align_bad = ((writes_vd_i || reads_vd_i) && misaligned(
      vd[2:0], emul_vd
  )) || (uses_vs2_i && misaligned(
      vs2[2:0], emul_vs2
  )) || (uses_vs1_i && misaligned(
      vs1[2:0], emul_vs1
  ));

  // OVERLAP RULES
  // A source may share registers with the destination only when both have the same EEW,
  // when a narrower source sits in the top of a wider destination, or when a narrower
  // destination sits in the bottom of a wider source. Reductions are exempt.
  wire [5:0] size_vd = 6'd1 << emul_vd;
  wire [5:0] size_vs2 = 6'd1 << emul_vs2;
  wire [5:0] size_vs1 = 6'd1 << emul_vs1;
  wire [5:0] vd_top_vs2 = {1'b0, vd} + size_vd - size_vs2;
  wire [5:0] vd_top_vs1 = {1'b0, vd} + size_vd - size_vs1;

  wire overlap_vs2 = writes_vd_i && uses_vs2_i && ((group_vs2 & dst_regs) != {RGV_NREG{1'b0}});
  wire overlap_vs1 = writes_vd_i && uses_vs1_i && ((group_vs1 & dst_regs) != {RGV_NREG{1'b0}});

  // a narrower source needs an EMUL of at least 1 to share the top of the destination
  wire vs2_frac = indexed && mem_emul_frac;
  wire vs2_overlap_ok = !slideup_i && (
      (mask_d_i || (eew_vd < eew_vs2)) ? (vs2 == vd) :
      (eew_vd > eew_vs2) ? (!vs2_frac && ({1'b0, vs2} == vd_top_vs2)) : 1'b1);
  wire vs1_overlap_ok = (mask_d_i || (eew_vd < eew_vs1)) ? (vs1 == vd) :
                        (eew_vd > eew_vs1) ? ({1'b0, vs1} == vd_top_vs1) : 1'b1;

  wire overlap_bad = !red_i && ((overlap_vs2 && !vs2_overlap_ok) || (overlap_vs1 && !vs1_overlap_ok));
  wire v0_bad = masked && writes_vd_i && !mask_d_i && !red_i && dst_regs[0];
  wire vstart_bad = red_i && (vstart_i != {RGV_VSTART_W{1'b0}});

  assign illegal_o = vill_i || widen_bad || mem_bad || align_bad || overlap_bad || v0_bad || vstart_bad;

  // SCOREBOARD CLEAR RANGE
  // EG indices within the destination group of the first and last body element. The mask
  // itself is built in the dispatch cycle, off the issue port's path.
  wire [RGV_VSTART_W-1:0] vl_last = vl_i[RGV_VSTART_W-1:0] - 1'b1;
  wire [2:0] eg_shift = single_d_i ? 3'd0 : mask_d_i ? 3'd7 : (3'd4 - eew_vd);

  // vslideup writes from the larger of vstart and its offset, and a pending count
  // must match the EGs an instruction writes.
  wire slide_past = slideup_i && (offset_i > {{(RGV_XLEN - RGV_VSTART_W) {1'b0}}, vstart_i});
  wire slide_beyond = slideup_i && (offset_i >= {{(RGV_XLEN - RGV_VL_W) {1'b0}}, vl_i});
  wire [RGV_VSTART_W-1:0] first_elem = slide_past ? offset_i[RGV_VSTART_W-1:0] : vstart_i;

  assign clr_body_o = writes_vd_i && (vl_i != {RGV_VL_W{1'b0}}) && ({1'b0, vstart_i} < vl_i) && !slide_beyond;
  assign clr_first_o = single_d_i ? {RGV_VSTART_W{1'b0}} : (first_elem >> eg_shift);
  assign clr_last_o = single_d_i ? {RGV_VSTART_W{1'b0}} : (vl_last >> eg_shift);

endmodule
