// Issue and configuration unit: dispatch, vector CSRs, vset, illegal instructions and register hazards.
`include "rgv_widths.vh"

module rgv_issue (
    input  wire                                           clk_i,
    input  wire                                           rst_ni,
    // issue port
    input  wire                                           issue_valid_i,
    output wire                                           issue_ready_o,
    input  wire [                        `RGV_INSN_W-1:0] issue_insn_i,
    input  wire [                          `RGV_XLEN-1:0] issue_rs1_i,
    input  wire [                          `RGV_XLEN-1:0] issue_rs2_i,
    input  wire [                         `RGV_TAG_W-1:0] issue_tag_i,
    // dispatch bus
    output wire [                         `RGV_NUNIT-1:0] ds_valid_o,
    input  wire [                         `RGV_NUNIT-1:0] ex_busy_i,
    input  wire [                         `RGV_NUNIT-1:0] ex_idle_i,
    input  wire [                           `RGV_NAL-1:0] ex_pub_valid_i,
    input  wire [                `RGV_NAL*`RGV_ROB_W-1:0] ex_pub_rob_i,
    input  wire [                `RGV_NAL*`RGV_POS_W-1:0] ex_pub_pos_i,
    input  wire [                           `RGV_NAL-1:0] ex_pub_done_valid_i,
    input  wire [                `RGV_NAL*`RGV_ROB_W-1:0] ex_pub_done_rob_i,
    output wire [                          `RGV_OP_W-1:0] ds_op_o,
    output wire                                           ds_masked_o,
    output wire [                        `RGV_OPND_W-1:0] ds_opnd_o,
    output wire                                           ds_wide_vs2_o,
    output wire [                         `RGV_REG_W-1:0] ds_vd_o,
    output wire [                         `RGV_REG_W-1:0] ds_vs1_o,
    output wire [                         `RGV_REG_W-1:0] ds_vs2_o,
    output wire [                          `RGV_XLEN-1:0] ds_scalar_o,
    output wire [                          `RGV_XLEN-1:0] ds_rs2_o,
    output wire [                         `RGV_SEW_W-1:0] ds_sew_o,
    output wire [                        `RGV_LMUL_W-1:0] ds_lmul_o,
    output wire [                          `RGV_VL_W-1:0] ds_vl_o,
    output wire [                      `RGV_VSTART_W-1:0] ds_vstart_o,
    output wire [                        `RGV_VXRM_W-1:0] ds_vxrm_o,
    output wire [                         `RGV_ROB_W-1:0] ds_rob_o,
    output wire [                         `RGV_CHK_W-1:0] ds_chk_o,
    output wire [                         `RGV_NUNIT-1:0] ds_prod_o,
    output wire [                           `RGV_NAL-1:0] ds_war_valid_o,
    output wire [                `RGV_NAL*`RGV_ROB_W-1:0] ds_war_rob_o,
    output wire                                           ds_first_hold_o,
    output wire [                         `RGV_MOP_W-1:0] ds_mop_o,
    output wire [                         `RGV_EEW_W-1:0] ds_eew_o,
    // staging bus
    output wire                                           st_valid_o,
    output wire [                          `RGV_OP_W-1:0] st_op_o,
    output wire                                           st_masked_o,
    output wire [                        `RGV_OPND_W-1:0] st_opnd_o,
    output wire                                           st_wide_vs2_o,
    output wire [                         `RGV_REG_W-1:0] st_vd_o,
    output wire [                         `RGV_REG_W-1:0] st_vs1_o,
    output wire [                         `RGV_REG_W-1:0] st_vs2_o,
    output wire [                          `RGV_XLEN-1:0] st_scalar_o,
    output wire [                          `RGV_XLEN-1:0] st_rs2_o,
    output wire [                         `RGV_SEW_W-1:0] st_sew_o,
    output wire [                        `RGV_LMUL_W-1:0] st_lmul_o,
    output wire [                          `RGV_VL_W-1:0] st_vl_o,
    output wire [                      `RGV_VSTART_W-1:0] st_vstart_o,
    output wire [                        `RGV_VXRM_W-1:0] st_vxrm_o,
    output wire [                         `RGV_CHK_W-1:0] st_chk_o,
    output wire [                         `RGV_MOP_W-1:0] st_mop_o,
    output wire [                         `RGV_EEW_W-1:0] st_eew_o,
    // ROB allocation
    output wire                                           alloc_valid_o,
    output wire [                         `RGV_TAG_W-1:0] alloc_tag_o,
    output wire [                        `RGV_UNIT_W-1:0] alloc_unit_o,
    output wire                                           alloc_done_o,
    output wire                                           alloc_trap_o,
    output wire [                       `RGV_CAUSE_W-1:0] alloc_cause_o,
    output wire [                          `RGV_XLEN-1:0] alloc_data_o,
    output wire [                      `RGV_VSTART_W-1:0] alloc_vstart_o,
    output wire [                       `RGV_VTYPE_W-1:0] alloc_vtype_o,
    output wire [                          `RGV_VL_W-1:0] alloc_vl_o,
    input  wire [                         `RGV_ROB_W-1:0] rob_tail_i,
    input  wire                                           rob_full_i,
    input  wire                                           rob_empty_i,
    // scoreboard
    output wire                                           sb_ds_valid_o,
    output wire [                          `RGV_NREG-1:0] sb_ds_regs_o,
    output wire [                           `RGV_NEG-1:0] sb_ds_clr_o,
    // completion, commit and traps
    input  wire [                         `RGV_NUNIT-1:0] cpl_valid_i,
    input  wire [              `RGV_NUNIT*`RGV_ROB_W-1:0] cpl_rob_i,
    input  wire                                           cmt_valid_i,
    input  wire                                           cmt_vxsat_i,
    input  wire                                           cmt_trap_i,
    input  wire [                      `RGV_VSTART_W-1:0] cmt_trap_vstart_i,
    input  wire [                       `RGV_VTYPE_W-1:0] cmt_trap_vtype_i,
    input  wire [                          `RGV_VL_W-1:0] cmt_trap_vl_i,
    input  wire                                           cmt_restore_i,
    input  wire                                           cmt_err_i,
    input  wire                                           trap_hold_i,
    input  wire                                           flush_i,
    input  wire                                           vrf_clear_busy_i,
    input  wire                                           cmt_fault_held_i,
    output wire [`RGV_ROB_DEPTH*`RGV_NREG*`RGV_OWN_W-1:0] iss_own_o,
    output wire                                           iss_fault_o,
    output wire                                           iq_busy_o
);

  `include "rgv_defines.vh"

  localparam integer NU = RGV_NUNIT;
  localparam [RGV_UNIT_W-1:0] UNIT_NONE = RGV_UNIT_NONE[RGV_UNIT_W-1:0];
  localparam [RGV_UNIT_W-1:0] UNIT_ALU0 = RGV_UNIT_ALU0[RGV_UNIT_W-1:0];
  localparam [RGV_UNIT_W-1:0] UNIT_MUL = RGV_UNIT_MUL[RGV_UNIT_W-1:0];

  // QUEUE
  wire                  ds_free;
  wire                  in_valid;
  wire [          31:0] in_insn;
  wire [          31:0] in_scalar;
  wire [          31:0] in_rs2;
  wire [ RGV_TAG_W-1:0] in_tag;
  wire                  in_pre_illegal;
  wire [RGV_UNIT_W-1:0] in_unit;
  wire [  RGV_OP_W-1:0] in_op;
  wire [           1:0] in_opnd;
  wire                  in_vset;
  wire                  in_csr;
  wire                  in_uses_vs1;
  wire                  in_uses_vs2;
  wire                  in_reads_vd;
  wire                  in_writes_vd;
  wire                  in_wide_d;
  wire                  in_wide_vs2;
  wire                  in_mask_d;
  wire                  in_single_d;
  wire                  in_single_vs1;
  wire                  in_single_vs2;
  wire                  in_red;
  wire                  in_slideup;
  wire                  in_mem;
  wire [           1:0] in_mop;
  wire [           1:0] in_eew;
  wire                  in_csr_sync;
  wire                  in_csr_write;
  wire                  in_vset_keep;
  wire                  in_vset_max;
  wire                  queue_busy;

  rgv_iq u_iq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .issue_valid_i   (issue_valid_i),
      .issue_ready_o   (issue_ready_o),
      .issue_insn_i    (issue_insn_i),
      .issue_rs1_i     (issue_rs1_i),
      .issue_rs2_i     (issue_rs2_i),
      .issue_tag_i     (issue_tag_i),
      .vrf_clear_busy_i(vrf_clear_busy_i),
      .hold_i          (cmt_restore_i),
      .flush_i         (flush_i),
      .ds_free_i       (ds_free),
      .in_valid_o      (in_valid),
      .in_insn_o       (in_insn),
      .in_scalar_o     (in_scalar),
      .in_rs2_o        (in_rs2),
      .in_tag_o        (in_tag),
      .in_illegal_o    (in_pre_illegal),
      .in_unit_o       (in_unit),
      .in_op_o         (in_op),
      .in_opnd_o       (in_opnd),
      .in_vset_o       (in_vset),
      .in_csr_o        (in_csr),
      .in_uses_vs1_o   (in_uses_vs1),
      .in_uses_vs2_o   (in_uses_vs2),
      .in_reads_vd_o   (in_reads_vd),
      .in_writes_vd_o  (in_writes_vd),
      .in_wide_d_o     (in_wide_d),
      .in_wide_vs2_o   (in_wide_vs2),
      .in_mask_d_o     (in_mask_d),
      .in_single_d_o   (in_single_d),
      .in_single_vs1_o (in_single_vs1),
      .in_single_vs2_o (in_single_vs2),
      .in_red_o        (in_red),
      .in_slideup_o    (in_slideup),
      .in_mem_o        (in_mem),
      .in_mop_o        (in_mop),
      .in_eew_o        (in_eew),
      .in_csr_sync_o   (in_csr_sync),
      .in_csr_write_o  (in_csr_write),
      .in_vset_keep_o  (in_vset_keep),
      .in_vset_max_o   (in_vset_max),
      .queue_busy_o    (queue_busy)
  );

  // VECTOR STATE
  wire                    vill;
  wire [             7:0] vtype;  // vma, vta, vsew, vlmul
  wire [    RGV_VL_W-1:0] vl;
  wire [RGV_VSTART_W-1:0] vstart;
  wire [             1:0] vxrm;
  wire [    RGV_XLEN-1:0] csr_old;
  wire                    csr_we_vstart;
  wire                    csr_we_vxrm;
  reg                     stop_q;

  // DISPATCH-STAGE REGISTERS
  reg                     ds_valid_q;
  reg                     ds_stale_q;  // decoded against a vstart or vxrm since rewritten
  reg  [            31:0] ds_insn_q;
  reg  [            31:0] ds_scalar_q;
  reg  [            31:0] ds_rs2_q;
  reg  [   RGV_TAG_W-1:0] ds_tag_q;
  reg  [  RGV_UNIT_W-1:0] ds_unit_q;
  reg  [    RGV_OP_W-1:0] ds_op_q;
  reg  [             1:0] ds_opnd_q;
  reg                     ds_vset_q;
  reg                     ds_csr_q;
  reg                     ds_vector_q;  // neither vset, CSR access nor predecode-illegal
  reg                     ds_pre_illegal_q;
  reg                     ds_uses_vs1_q;
  reg                     ds_uses_vs2_q;
  reg                     ds_reads_vd_q;
  reg                     ds_writes_vd_q;
  reg                     ds_wide_d_q;
  reg                     ds_wide_vs2_q;
  reg                     ds_mask_d_q;
  reg                     ds_single_d_q;
  reg                     ds_single_vs1_q;
  reg                     ds_single_vs2_q;
  reg                     ds_red_q;
  reg                     ds_slideup_q;
  reg                     ds_mem_q;
  reg  [             1:0] ds_mop_q;
  reg  [             1:0] ds_eew_q;
  reg                     ds_csr_sync_q;
  reg                     ds_csr_write_q;
  reg                     ds_vset_keep_q;
  reg                     ds_vset_max_q;

  // decode results
  reg                     ds_illegal_q;
  reg                     ds_aligned_q;  // per-EG hazard class
  reg  [    RGV_NREG-1:0] ds_dst_q;
  reg  [    RGV_NREG-1:0] ds_src_q;
  reg  [   RGV_CHK_W-1:0] ds_chk_q;
  reg                     ds_clr_body_q;
  reg  [RGV_VSTART_W-1:0] ds_clr_first_q;
  reg  [RGV_VSTART_W-1:0] ds_clr_last_q;
  reg  [   RGV_SEW_W-1:0] ds_sew_q;
  reg  [  RGV_LMUL_W-1:0] ds_lmul_q;
  reg  [    RGV_VL_W-1:0] ds_vl_q;
  reg  [RGV_VSTART_W-1:0] ds_vstart_q;
  reg  [             1:0] ds_vxrm_q;
  reg                     ds_vset_vill_q;
  reg  [             7:0] ds_vset_vtype_q;
  reg  [    RGV_VL_W-1:0] ds_vset_vl_q;

  // DECODE SOURCE
  // A stale instruction is decoded again in place, from its own predecoded fields.
  wire                    redecode = ds_valid_q && ds_stale_q && !flush_i;
  wire                    ds_load = in_valid || redecode;

  wire [            31:0] dec_insn = redecode ? ds_insn_q : in_insn;
  wire [            31:0] dec_scalar = redecode ? ds_scalar_q : in_scalar;
  wire [            31:0] dec_rs2 = redecode ? ds_rs2_q : in_rs2;
  wire [  RGV_UNIT_W-1:0] dec_unit = redecode ? ds_unit_q : in_unit;
  wire [    RGV_OP_W-1:0] dec_op = redecode ? ds_op_q : in_op;
  wire [             1:0] dec_opnd = redecode ? ds_opnd_q : in_opnd;
  wire                    dec_pre_illegal = redecode ? ds_pre_illegal_q : in_pre_illegal;
  wire                    dec_vset = redecode ? ds_vset_q : in_vset;
  wire                    dec_csr = redecode ? ds_csr_q : in_csr;
  wire                    dec_uses_vs1 = redecode ? ds_uses_vs1_q : in_uses_vs1;
  wire                    dec_uses_vs2 = redecode ? ds_uses_vs2_q : in_uses_vs2;
  wire                    dec_reads_vd = redecode ? ds_reads_vd_q : in_reads_vd;
  wire                    dec_writes_vd = redecode ? ds_writes_vd_q : in_writes_vd;
  wire                    dec_wide_d = redecode ? ds_wide_d_q : in_wide_d;
  wire                    dec_wide_vs2 = redecode ? ds_wide_vs2_q : in_wide_vs2;
  wire                    dec_mask_d = redecode ? ds_mask_d_q : in_mask_d;
  wire                    dec_single_d = redecode ? ds_single_d_q : in_single_d;
  wire                    dec_single_vs1 = redecode ? ds_single_vs1_q : in_single_vs1;
  wire                    dec_single_vs2 = redecode ? ds_single_vs2_q : in_single_vs2;
  wire                    dec_red = redecode ? ds_red_q : in_red;
  wire                    dec_slideup = redecode ? ds_slideup_q : in_slideup;
  wire                    dec_mem = redecode ? ds_mem_q : in_mem;
  wire [             1:0] dec_mop = redecode ? ds_mop_q : in_mop;
  wire [             1:0] dec_eew = redecode ? ds_eew_q : in_eew;
  wire                    dec_vset_keep = redecode ? ds_vset_keep_q : in_vset_keep;
  wire                    dec_vset_max = redecode ? ds_vset_max_q : in_vset_max;

  // FORWARDED VECTOR STATE
  // An instruction enters a full stage only in the cycle the one ahead of it
  // dispatches, so it is decoded with the state that dispatch leaves behind: a
  // vset's own result, or vstart 0 after any legal vector instruction.
  wire                    ds_err = cmt_err_i;
  // The select uses registered state alone: when the stage holds an instruction
  // that does not dispatch, nothing enters and the decode is discarded.
  wire                    ahead_takes = ds_valid_q && !ds_stale_q && !ds_err && !ds_illegal_q;
  wire                    ahead_vset = ahead_takes && ds_vset_q;
  wire                    ahead_zero = ahead_takes && !ds_csr_q;

  wire                    fwd_vill = ahead_vset ? ds_vset_vill_q : vill;
  wire [    RGV_VL_W-1:0] fwd_vl = ahead_vset ? ds_vset_vl_q : vl;
  wire [RGV_VSTART_W-1:0] fwd_vstart = ahead_zero ? {RGV_VSTART_W{1'b0}} : vstart;
  wire [             1:0] fwd_sew = ahead_vset ? ds_vset_vtype_q[4:3] : vtype[4:3];
  wire [             1:0] fwd_lmul = ahead_vset ? ds_vset_vtype_q[1:0] : vtype[1:0];

  // DECODE
  wire                    dec_illegal;
  wire [    RGV_NREG-1:0] dec_dst;
  wire [    RGV_NREG-1:0] dec_src;
  wire [             3:0] dec_chk;
  wire                    dec_clr_body;
  wire [RGV_VSTART_W-1:0] dec_clr_first;
  wire [RGV_VSTART_W-1:0] dec_clr_last;

  rgv_issue_dec u_dec (
      .masked_i    (!dec_insn[25]),
      .vd_i        (dec_insn[11:7]),
      .vs1_i       (dec_insn[19:15]),
      .vs2_i       (dec_insn[24:20]),
      .uses_vs1_i  (dec_uses_vs1),
      .uses_vs2_i  (dec_uses_vs2),
      .reads_vd_i  (dec_reads_vd),
      .writes_vd_i (dec_writes_vd),
      .wide_d_i    (dec_wide_d),
      .wide_vs2_i  (dec_wide_vs2),
      .mask_d_i    (dec_mask_d),
      .single_d_i  (dec_single_d),
      .single_vs1_i(dec_single_vs1),
      .single_vs2_i(dec_single_vs2),
      .red_i       (dec_red),
      .slideup_i   (dec_slideup),
      .mem_i       (dec_mem),
      .mop_i       (dec_mop),
      .eew_i       (dec_eew),
      .vill_i      (fwd_vill),
      .sew_i       (fwd_sew),
      .lmul_i      (fwd_lmul),
      .vl_i        (fwd_vl),
      .vstart_i    (fwd_vstart),
      .offset_i    (dec_scalar),
      .illegal_o   (dec_illegal),
      .dst_regs_o  (dec_dst),
      .src_regs_o  (dec_src),
      .chk_o       (dec_chk),
      .clr_body_o  (dec_clr_body),
      .clr_first_o (dec_clr_first),
      .clr_last_o  (dec_clr_last)
  );

  wire dec_vector = !dec_pre_illegal && !dec_vset && !dec_csr;

  // ALIGNED CLASS
  // Single-width element-wise operations, whose micro-op k reads and writes EG k of
  // every group, resolve WAR and WAW per EG.
  wire dec_alu_aligned = (dec_unit == UNIT_ALU0) && (dec_op <= RGV_ALU_ASUB) && !dec_wide_d && !dec_wide_vs2;
  wire dec_mul_aligned = (dec_unit == UNIT_MUL) && ((dec_op <= RGV_MUL_MULHSU) ||
      (dec_op == RGV_MUL_MACC) || (dec_op == RGV_MUL_NMSAC) || (dec_op == RGV_MUL_SMUL));
  wire dec_aligned = dec_vector && (dec_alu_aligned || dec_mul_aligned);
  wire dec_illegal_all = dec_pre_illegal || (dec_vector && dec_illegal);

  // VSET RESULT
  wire new_vill = dec_rs2[31];
  wire [7:0] new_vtype = dec_rs2[7:0];
  wire [3:0] new_ratio = 4'd6 + {2'd0, new_vtype[1:0]} - {1'b0, new_vtype[5:3]};
  wire [3:0] fwd_ratio = 4'd6 + {2'd0, fwd_lmul} - {2'd0, fwd_sew};
  wire [RGV_VL_W-1:0] new_vlmax = (10'd64 << new_vtype[1:0]) >> new_vtype[4:3];

  // keeping vl needs an unchanged VLMAX; a vill vtype has none
  wire dec_vset_vill = new_vill || (dec_vset_keep && (fwd_vill || (new_ratio != fwd_ratio)));
  wire [RGV_VL_W-1:0] dec_vset_vl = dec_vset_vill ? {RGV_VL_W{1'b0}} :
                                    dec_vset_keep ? fwd_vl :
                                    dec_vset_max ? new_vlmax : dec_scalar[RGV_VL_W-1:0];

  // An instruction decoded while a CSR write or a trap changes the state it was
  // decoded with is decoded again in the next cycle instead of dispatching.
  wire state_moves = csr_we_vstart || csr_we_vxrm || cmt_trap_i;

  // DISPATCH-STAGE LOAD
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_valid_q <= 1'b0;
      ds_stale_q <= 1'b0;
    end else if (flush_i) begin
      ds_valid_q <= 1'b0;
      ds_stale_q <= 1'b0;
    end else if (ds_load) begin
      ds_valid_q <= 1'b1;
      ds_stale_q <= state_moves;
    end else if (ds_free) begin
      ds_valid_q <= 1'b0;
      ds_stale_q <= 1'b0;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_insn_q        <= 32'd0;
      ds_scalar_q      <= 32'd0;
      ds_rs2_q         <= 32'd0;
      ds_tag_q         <= {RGV_TAG_W{1'b0}};
      ds_unit_q        <= UNIT_NONE;
      ds_op_q          <= {RGV_OP_W{1'b0}};
      ds_opnd_q        <= RGV_OPND_VV;
      ds_vset_q        <= 1'b0;
      ds_csr_q         <= 1'b0;
      ds_vector_q      <= 1'b0;
      ds_pre_illegal_q <= 1'b0;
      ds_uses_vs1_q    <= 1'b0;
      ds_uses_vs2_q    <= 1'b0;
      ds_reads_vd_q    <= 1'b0;
      ds_writes_vd_q   <= 1'b0;
      ds_wide_d_q      <= 1'b0;
      ds_wide_vs2_q    <= 1'b0;
      ds_mask_d_q      <= 1'b0;
      ds_single_d_q    <= 1'b0;
      ds_single_vs1_q  <= 1'b0;
      ds_single_vs2_q  <= 1'b0;
      ds_red_q         <= 1'b0;
      ds_slideup_q     <= 1'b0;
      ds_mem_q         <= 1'b0;
      ds_mop_q         <= 2'd0;
      ds_eew_q         <= 2'd0;
      ds_csr_sync_q    <= 1'b0;
      ds_csr_write_q   <= 1'b0;
      ds_vset_keep_q   <= 1'b0;
      ds_vset_max_q    <= 1'b0;
      ds_illegal_q     <= 1'b0;
      ds_aligned_q     <= 1'b0;
      ds_dst_q         <= {RGV_NREG{1'b0}};
      ds_src_q         <= {RGV_NREG{1'b0}};
      ds_chk_q         <= {RGV_CHK_W{1'b0}};
      ds_clr_body_q    <= 1'b0;
      ds_clr_first_q   <= {RGV_VSTART_W{1'b0}};
      ds_clr_last_q    <= {RGV_VSTART_W{1'b0}};
      ds_sew_q         <= RGV_SEW_8;
      ds_lmul_q        <= RGV_LMUL_1;
      ds_vl_q          <= {RGV_VL_W{1'b0}};
      ds_vstart_q      <= {RGV_VSTART_W{1'b0}};
      ds_vxrm_q        <= RGV_VXRM_RNU;
      ds_vset_vill_q   <= 1'b1;
      ds_vset_vtype_q  <= 8'd0;
      ds_vset_vl_q     <= {RGV_VL_W{1'b0}};
    end else if (ds_load) begin
      ds_insn_q        <= dec_insn;
      ds_scalar_q      <= dec_scalar;
      ds_rs2_q         <= dec_rs2;
      ds_tag_q         <= redecode ? ds_tag_q : in_tag;
      ds_unit_q        <= dec_unit;
      ds_op_q          <= dec_op;
      ds_opnd_q        <= dec_opnd;
      ds_vset_q        <= dec_vset;
      ds_csr_q         <= dec_csr;
      ds_vector_q      <= dec_vector;
      ds_pre_illegal_q <= dec_pre_illegal;
      ds_uses_vs1_q    <= dec_uses_vs1;
      ds_uses_vs2_q    <= dec_uses_vs2;
      ds_reads_vd_q    <= dec_reads_vd;
      ds_writes_vd_q   <= dec_writes_vd;
      ds_wide_d_q      <= dec_wide_d;
      ds_wide_vs2_q    <= dec_wide_vs2;
      ds_mask_d_q      <= dec_mask_d;
      ds_single_d_q    <= dec_single_d;
      ds_single_vs1_q  <= dec_single_vs1;
      ds_single_vs2_q  <= dec_single_vs2;
      ds_red_q         <= dec_red;
      ds_slideup_q     <= dec_slideup;
      ds_mem_q         <= dec_mem;
      ds_mop_q         <= dec_mop;
      ds_eew_q         <= dec_eew;
      ds_csr_sync_q    <= redecode ? ds_csr_sync_q : in_csr_sync;
      ds_csr_write_q   <= redecode ? ds_csr_write_q : in_csr_write;
      ds_vset_keep_q   <= dec_vset_keep;
      ds_vset_max_q    <= dec_vset_max;
      ds_illegal_q     <= dec_illegal_all;
      ds_aligned_q     <= dec_aligned;
      ds_dst_q         <= dec_dst;
      ds_src_q         <= dec_src;
      ds_chk_q         <= dec_chk;
      ds_clr_body_q    <= dec_clr_body;
      ds_clr_first_q   <= dec_clr_first;
      ds_clr_last_q    <= dec_clr_last;
      ds_sew_q         <= fwd_sew;
      ds_lmul_q        <= fwd_lmul;
      ds_vl_q          <= fwd_vl;
      ds_vstart_q      <= fwd_vstart;
      ds_vxrm_q        <= vxrm;
      ds_vset_vill_q   <= dec_vset_vill;
      ds_vset_vtype_q  <= dec_vset_vill ? 8'd0 : new_vtype;
      ds_vset_vl_q     <= dec_vset_vl;
    end
  end

  // STAGING BUS
  assign st_valid_o = ds_load;
  assign st_op_o = dec_op;
  assign st_masked_o = !dec_insn[25];
  assign st_opnd_o = dec_opnd;
  assign st_wide_vs2_o = dec_wide_vs2;
  assign st_vd_o = dec_insn[11:7];
  assign st_vs1_o = dec_insn[19:15];
  assign st_vs2_o = dec_insn[24:20];
  assign st_scalar_o = dec_scalar;
  assign st_rs2_o = dec_rs2;
  assign st_sew_o = fwd_sew;
  assign st_lmul_o = fwd_lmul;
  assign st_vl_o = fwd_vl;
  assign st_vstart_o = fwd_vstart;
  assign st_vxrm_o = vxrm;
  assign st_chk_o = dec_chk;
  assign st_mop_o = dec_mop;
  assign st_eew_o = dec_eew;

  // HAZARDS AND UNIT CHOICE
  wire ds_issue;
  wire unit_go;
  wire [NU-1:0] target;
  wire [RGV_UNIT_W-1:0] target_index;
  wire [NU-1:0] prod_units;

  rgv_issue_hazard u_hazard (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .issue_i       (ds_issue),
      .rob_tail_i    (rob_tail_i),
      .cpl_valid_i   (cpl_valid_i),
      .cpl_rob_i     (cpl_rob_i),
      .unit_i             (ds_unit_q),
      .dst_i              (ds_dst_q),
      .src_i              (ds_src_q),
      .aligned_i          (ds_aligned_q),
      .emul_i             (ds_lmul_q),
      .mask_i             (!ds_insn_q[25]),
      .body_i             (ds_clr_body_q),
      .first_i            (ds_clr_first_q[RGV_GEG_W-1:0]),
      .last_i             (ds_clr_last_q[RGV_GEG_W-1:0]),
      .ex_busy_i          (ex_busy_i),
      .ex_idle_i          (ex_idle_i),
      .ex_pub_valid_i     (ex_pub_valid_i),
      .ex_pub_rob_i       (ex_pub_rob_i),
      .ex_pub_pos_i       (ex_pub_pos_i),
      .ex_pub_done_valid_i(ex_pub_done_valid_i),
      .ex_pub_done_rob_i  (ex_pub_done_rob_i),
      .go_o               (unit_go),
      .target_o           (target),
      .target_index_o     (target_index),
      .prod_units_o       (prod_units),
      .war_valid_o        (ds_war_valid_o),
      .war_rob_o          (ds_war_rob_o),
      .first_hold_o       (ds_first_hold_o),
      .own_o              (iss_own_o),
      .fault_o            (iss_fault_o)
  );

  // DISPATCH DECISION
  // Each CSR access that touches vstart or the fixed-point state waits for an empty
  // ROB, so it sees every older saturation and no older instruction sees its write.
  // While an internal error waits for an instruction to trap at, the next one is
  // allocated into the empty ROB without a unit and changes no state, and the
  // commit unit turns it into the trap.
  wire ds_base = ds_valid_q && !ds_stale_q && !stop_q && !rob_full_i && !flush_i && !cmt_restore_i &&
                 (ds_err ? rob_empty_i : !trap_hold_i);
  wire csr_go = !ds_csr_sync_q || rob_empty_i;
  // Everything behind an entry that completed with a memory fault is flushed by its
  // trap, and a further writer of its destination could raise a pending count to 3.
  wire kind_go = (ds_illegal_q || ds_err) ? 1'b1 : ds_vset_q ? 1'b1 : ds_csr_q ? csr_go :
                 (unit_go && !cmt_fault_held_i);
  wire ds_go = ds_base && kind_go;
  wire ds_run = ds_go && !ds_err;
  assign ds_issue = ds_run && !ds_illegal_q && ds_vector_q;
  wire [NU-1:0] ds_target = ds_issue ? target : {NU{1'b0}};
  wire csr_we = ds_run && !ds_illegal_q && ds_csr_q && ds_csr_write_q;

  assign ds_free = !ds_valid_q || ds_go;

  // VECTOR CSRS
  wire vset_we = ds_run && !ds_illegal_q && ds_vset_q;
  wire vector_done = ds_run && !ds_illegal_q && !ds_csr_q;

  rgv_issue_csr u_csr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .csr_num_i        (ds_insn_q[31:20]),
      .csr_func_i       (ds_insn_q[13:12]),
      .csr_src_i        (ds_scalar_q[RGV_VSTART_W-1:0]),
      .csr_we_i         (csr_we),
      .vset_we_i        (vset_we),
      .vset_vill_i      (ds_vset_vill_q),
      .vset_vtype_i     (ds_vset_vtype_q),
      .vset_vl_i        (ds_vset_vl_q),
      .vector_done_i    (vector_done),
      .cmt_valid_i      (cmt_valid_i),
      .cmt_vxsat_i      (cmt_vxsat_i),
      .cmt_trap_i       (cmt_trap_i),
      .cmt_trap_vstart_i(cmt_trap_vstart_i),
      .cmt_trap_vtype_i (cmt_trap_vtype_i),
      .cmt_trap_vl_i    (cmt_trap_vl_i),
      .vill_o           (vill),
      .vtype_o          (vtype),
      .vl_o             (vl),
      .vstart_o         (vstart),
      .vxrm_o           (vxrm),
      .csr_old_o        (csr_old),
      .vstart_write_o   (csr_we_vstart),
      .vxrm_write_o     (csr_we_vxrm)
  );

  // STOP BEHIND A TRAP
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
    end else if (flush_i) begin
      stop_q <= 1'b0;
    end else if (ds_go && (ds_illegal_q || ds_err)) begin
      stop_q <= 1'b1;
    end
  end

  // DISPATCH BUS
  // The producer units leave out the receiving unit, whose older writes stay in order.
  assign ds_valid_o = ds_target;
  assign ds_op_o = ds_op_q;
  assign ds_masked_o = !ds_insn_q[25];
  assign ds_opnd_o = ds_opnd_q;
  assign ds_wide_vs2_o = ds_wide_vs2_q;
  assign ds_vd_o = ds_insn_q[11:7];
  assign ds_vs1_o = ds_insn_q[19:15];
  assign ds_vs2_o = ds_insn_q[24:20];
  assign ds_scalar_o = ds_scalar_q;
  assign ds_rs2_o = ds_rs2_q;
  assign ds_sew_o = ds_sew_q;
  assign ds_lmul_o = ds_lmul_q;
  assign ds_vl_o = ds_vl_q;
  assign ds_vstart_o = ds_vstart_q;
  assign ds_vxrm_o = ds_vxrm_q;
  assign ds_rob_o = rob_tail_i;
  assign ds_chk_o = ds_chk_q;
  assign ds_prod_o = prod_units & ~target;
  assign ds_mop_o = ds_mop_q;
  assign ds_eew_o = ds_eew_q;

  // ROB ALLOCATION
  assign alloc_valid_o = ds_go;
  assign alloc_tag_o = ds_tag_q;
  assign alloc_unit_o = ds_issue ? target_index : UNIT_NONE;
  assign alloc_done_o = !ds_issue;
  assign alloc_trap_o = ds_illegal_q && !ds_err;
  assign alloc_cause_o = alloc_trap_o ? RGV_CAUSE_ILLEGAL : {RGV_CAUSE_W{1'b0}};
  assign alloc_data_o   = ds_err ? {RGV_XLEN{1'b0}} :
                          ds_illegal_q ? ds_insn_q :
                          ds_vset_q ? {{(RGV_XLEN - RGV_VL_W) {1'b0}}, ds_vset_vl_q} :
                          ds_csr_q ? csr_old : {RGV_XLEN{1'b0}};
  assign alloc_vstart_o = vstart;
  assign alloc_vtype_o = {vill, vtype};
  assign alloc_vl_o = vl;

  // SCOREBOARD DISPATCH
  // The clear mask is ready well before the dispatch decision that qualifies it.
  rgv_issue_clr u_clr (
      .vd_i   (ds_insn_q[11:7]),
      .body_i (ds_clr_body_q),
      .first_i(ds_clr_first_q),
      .last_i (ds_clr_last_q),
      .clr_o  (sb_ds_clr_o),
      .regs_o (sb_ds_regs_o)
  );

  assign sb_ds_valid_o = ds_issue && ds_writes_vd_q;

  assign iq_busy_o = ds_valid_q || queue_busy;

endmodule
