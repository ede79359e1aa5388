// ALU sequencer: the two contexts, the position within the sequenced instruction and the request of its next micro-op.
`include "rgv_widths.vh"

module rgv_alu_seq #(
    parameter integer UNIT    = 0,
    parameter integer BASE_W  = 9,                 // element index of a micro-op's first element
    parameter integer ELEMS_W = 16,                // most elements in one micro-op
    parameter integer END_W   = `RGV_VSTART_W + 1  // element after a destination group, up to 512
) (
    input  wire                             clk_i,
    input  wire [`RGV_NUNIT*`RGV_ROB_W-1:0] cpl_rob_i,
    input  wire [           `RGV_NUNIT-1:0] cpl_valid_i,
    input  wire                             ds_first_hold_i,
    input  wire [           `RGV_NUNIT-1:0] ds_prod_i,
    input  wire [           `RGV_ROB_W-1:0] ds_rob_i,
    input  wire                             ds_valid_i,
    input  wire [  `RGV_NAL*`RGV_ROB_W-1:0] ds_war_rob_i,
    input  wire [             `RGV_NAL-1:0] ds_war_valid_i,
    input  wire                             ex_ctx_q,
    input  wire [  `RGV_NAL*`RGV_ROB_W-1:0] ex_pub_done_rob_i,
    input  wire [             `RGV_NAL-1:0] ex_pub_done_valid_i,
    input  wire [  `RGV_NAL*`RGV_POS_W-1:0] ex_pub_pos_i,
    input  wire [  `RGV_NAL*`RGV_ROB_W-1:0] ex_pub_rob_i,
    input  wire [             `RGV_NAL-1:0] ex_pub_valid_i,
    input  wire [                      1:0] ex_seq_group_q,
    input  wire                             ex_seq_half_q,
    input  wire [           `RGV_GEG_W-1:0] ex_seq_idx_q,
    input  wire                             ex_seq_loaded_q,
    input  wire                             ex_valid_q,
    input  wire                             flush_i,
    input  wire                             gr_gnt_i,
    input  wire                             rd_ctx_q,
    input  wire [                      1:0] rd_seq_group_q,
    input  wire                             rd_seq_half_q,
    input  wire [           `RGV_GEG_W-1:0] rd_seq_idx_q,
    input  wire                             rd_seq_loaded_q,
    input  wire                             rd_valid_q,
    input  wire                             rp_kill_i,
    input  wire                             rp_squash_i,
    input  wire                             rp_wbkill_i,
    input  wire                             rst_ni,
    input  wire                             second_half,
    input  wire [           `RGV_GEG_W-1:0] second_idx,
    input  wire                             second_last,
    input  wire                             second_loaded,
    input  wire                             second_mload,
    input  wire [      `RGV_RD_ADDRS_W-1:0] second_rd_addr,
    input  wire [             `RGV_NRD-1:0] second_rd_chk,
    input  wire [             `RGV_NRD-1:0] second_rd_en,
    input  wire [                      1:0] second_uop_group,
    input  wire [           `RGV_EGA_W-1:0] second_wr_addr,
    input  wire                             second_write,
    input  wire [           `RGV_CHK_W-1:0] stg_chk_q,
    input  wire                             stg_cmp_q,
    input  wire                             stg_empty_q,
    input  wire [           `RGV_GEG_W-1:0] stg_first_idx_q,
    input  wire [                      1:0] stg_group_q,
    input  wire [           `RGV_GEG_W-1:0] stg_last_idx_q,
    input  wire                             stg_last_q,
    input  wire                             stg_masked_q,
    input  wire                             stg_narrow_q,
    input  wire [            `RGV_OP_W-1:0] stg_op_q,
    input  wire [          `RGV_OPND_W-1:0] stg_opnd_q,
    input  wire [      `RGV_RD_ADDRS_W-1:0] stg_rd_addr_q,
    input  wire [             `RGV_NRD-1:0] stg_rd_chk_q,
    input  wire [             `RGV_NRD-1:0] stg_rd_en_q,
    input  wire [            `RGV_XLEN-1:0] stg_scalar_q,
    input  wire [           `RGV_SEW_W-1:0] stg_sew_q,
    input  wire                             stg_single_q,
    input  wire [           `RGV_REG_W-1:0] stg_vd_q,
    input  wire [            `RGV_VL_W-1:0] stg_vl_q,
    input  wire [           `RGV_REG_W-1:0] stg_vs1_q,
    input  wire [           `RGV_REG_W-1:0] stg_vs2_q,
    input  wire [        `RGV_VSTART_W-1:0] stg_vstart_q,
    input  wire [          `RGV_VXRM_W-1:0] stg_vxrm_q,
    input  wire                             stg_wide_vs2_q,
    input  wire                             stg_widen_q,
    input  wire [           `RGV_EGA_W-1:0] stg_wr_addr_q,
    input  wire                             stg_write_q,
    input  wire                             wb_ctx_q,
    input  wire [                END_W-1:0] wb_end_q,
    input  wire                             wb_last_q,
    input  wire [           `RGV_ROB_W-1:0] wb_rob_q,
    input  wire                             wb_write_q,
    output wire [           `RGV_ROB_W-1:0] cpl_rob_o,
    output wire                             cpl_valid_o,
    output wire                             drop_rd,
    output wire                             ex_busy_o,
    output wire                             ex_idle_o,
    output wire                             ex_live,
    output wire [           `RGV_ROB_W-1:0] ex_pub_done_rob_o,
    output wire                             ex_pub_done_valid_o,
    output wire [           `RGV_POS_W-1:0] ex_pub_pos_o,
    output wire [           `RGV_ROB_W-1:0] ex_pub_rob_o,
    output wire                             ex_pub_valid_o,
    output wire                             first_grant,
    output wire                             gr_first_o,
    output wire [           `RGV_NUNIT-1:0] gr_prod_o,
    output wire [      `RGV_RD_ADDRS_W-1:0] gr_rd_addr_o,
    output wire [             `RGV_NRD-1:0] gr_rd_chk_o,
    output wire [             `RGV_NRD-1:0] gr_rd_en_o,
    output wire                             gr_req_o,
    output wire [           `RGV_ROB_W-1:0] gr_rob_o,
    output wire [           `RGV_EGA_W-1:0] gr_wr_addr_o,
    output wire                             gr_wr_en_o,
    output wire                             gr_wr_ok_o,
    output wire                             grant,
    output reg  [                      1:0] mask_group_q,
    output reg                              mask_loaded_q,
    output wire                             rewind,
    output wire                             seq_ctx_q,
    output wire                             seq_grant,
    output reg                              seq_half_q,
    output reg  [           `RGV_GEG_W-1:0] seq_idx_q,
    output wire                             seq_masked_q,
    output wire [            `RGV_OP_W-1:0] seq_op_q,
    output wire [          `RGV_OPND_W-1:0] seq_opnd_q,
    output wire [           `RGV_ROB_W-1:0] seq_rob_q,
    output wire [            `RGV_XLEN-1:0] seq_scalar_q,
    output wire [           `RGV_SEW_W-1:0] seq_sew_q,
    output wire                             seq_valid_q,
    output wire [          `RGV_VXRM_W-1:0] seq_vxrm_q,
    output wire                             seq_wide_vs2_q,
    output wire                             seq_widen_q,
    output wire [           `RGV_ROB_W-1:0] stop_rob_o,
    output wire                             stop_valid_o,
    output wire [        `RGV_VSTART_W-1:0] stop_vstart_o,
    output wire                             take_ctx,
    output wire [               BASE_W-1:0] uop_base,
    output wire [              ELEMS_W-1:0] uop_body,
    output wire [                END_W-1:0] uop_end,
    output wire                             uop_last,
    output wire                             uop_mload,
    output wire                             uop_write
);

  `include "rgv_defines.vh"

  localparam integer IDX_W = RGV_GEG_W;  // element group index within a register group

  // CONTEXTS
  // Each context holds one instruction with its fields, ROB index and the request
  // fields of its first micro-op, which a younger instruction restarts from after a
  // rewind into the older one.
  localparam integer INS_W = RGV_OP_W + 4 + RGV_OPND_W + 1 + 3 * RGV_REG_W + RGV_XLEN + RGV_SEW_W + RGV_VL_W +
      RGV_VSTART_W + RGV_VXRM_W + RGV_ROB_W + RGV_CHK_W + RGV_NUNIT + 2 * IDX_W + 1;
  localparam integer FIRST_W = 2 * RGV_NRD + RGV_RD_ADDRS_W + 1 + RGV_EGA_W + 2 + 2;
  localparam integer CTX_W = INS_W + FIRST_W;
  localparam integer ZERO_BIT = FIRST_W;  // the instruction has no micro-op
  localparam integer ROB_LO = FIRST_W + 1 + 2 * IDX_W + RGV_NUNIT + RGV_CHK_W;

  wire [CTX_W-1:0] stg_ctx = {
    stg_op_q,
    stg_widen_q,
    stg_narrow_q,
    stg_cmp_q,
    stg_masked_q,
    stg_opnd_q,
    stg_wide_vs2_q,
    stg_vd_q,
    stg_vs1_q,
    stg_vs2_q,
    stg_scalar_q,
    stg_sew_q,
    stg_vl_q,
    stg_vstart_q,
    stg_vxrm_q,
    ds_rob_i,
    stg_chk_q,
    ds_prod_i,
    stg_last_idx_q,
    stg_first_idx_q,
    stg_empty_q,
    stg_rd_en_q,
    stg_rd_addr_q,
    stg_rd_chk_q,
    stg_write_q,
    stg_wr_addr_q,
    stg_masked_q,
    stg_last_q,
    stg_group_q
  };

  wire [CTX_W-1:0] seq_fields;
  wire [CTX_W-1:0] young_fields;
  wire unused_last_grant;
  wire young_start;
  wire rewind_ex;
  wire [CTX_W-1:0] back_fields;

  // SEQUENCER STATE

  // sequenced instruction
  wire seq_narrow_q;
  wire seq_cmp_q;
  wire [RGV_REG_W-1:0] seq_vd_q;
  wire [RGV_REG_W-1:0] seq_vs1_q;
  wire [RGV_REG_W-1:0] seq_vs2_q;
  wire [RGV_VL_W-1:0] seq_vl_q;
  wire [RGV_VSTART_W-1:0] seq_vstart_q;
  wire [RGV_CHK_W-1:0] seq_chk_q;
  wire [RGV_NUNIT-1:0] seq_prod_q;
  wire [IDX_W-1:0] seq_last_q;
  wire [IDX_W-1:0] unused_seq_first_idx;
  wire unused_seq_zero;
  wire [FIRST_W-1:0] unused_seq_first;

  assign {
    seq_op_q,
    seq_widen_q,
    seq_narrow_q,
    seq_cmp_q,
    seq_masked_q,
    seq_opnd_q,
    seq_wide_vs2_q,
    seq_vd_q,
    seq_vs1_q,
    seq_vs2_q,
    seq_scalar_q,
    seq_sew_q,
    seq_vl_q,
    seq_vstart_q,
    seq_vxrm_q,
    seq_rob_q,
    seq_chk_q,
    seq_prod_q,
    seq_last_q,
    unused_seq_first_idx,
    unused_seq_zero,
    unused_seq_first
  } = seq_fields;

  // younger context and its first micro-op
  wire [INS_W-2*IDX_W-2:0] unused_young_ins = young_fields[CTX_W-1:FIRST_W+2*IDX_W+1];
  wire [IDX_W-1:0] unused_young_last = young_fields[FIRST_W+2*IDX_W:FIRST_W+IDX_W+1];
  wire [IDX_W-1:0] young_first_idx = young_fields[FIRST_W+IDX_W:FIRST_W+1];
  wire unused_young_zero = young_fields[ZERO_BIT];
  wire [RGV_NRD-1:0] young_rd_en;
  wire [RGV_RD_ADDRS_W-1:0] young_rd_addr;
  wire [RGV_NRD-1:0] young_rd_chk;
  wire young_write;
  wire [RGV_EGA_W-1:0] young_wr_addr;
  wire young_mload;
  wire young_last;
  wire [1:0] young_group;
  assign {
    young_rd_en,
    young_rd_addr,
    young_rd_chk,
    young_write,
    young_wr_addr,
    young_mload,
    young_last,
    young_group
  } = young_fields[FIRST_W-1:0];

  // request registers and present micro-op
  wire [RGV_NRD-1:0] req_rd_en_q;
  wire [RGV_RD_ADDRS_W-1:0] req_rd_addr_q;
  wire [RGV_NRD-1:0] req_rd_chk_q;
  wire req_write_q;
  wire req_mload_q;
  wire req_last_q;
  wire [1:0] req_group_q;
  wire [RGV_EGA_W-1:0] req_wr_addr_q;

  // FOLLOWING MICRO-OP
  // Computed from registered state ahead of the grant, which only picks it.
  wire [IDX_W-1:0] adv_idx = (!req_mload_q && (!seq_narrow_q || seq_half_q)) ? seq_idx_q + 5'd1 : seq_idx_q;
  wire adv_half = (!req_mload_q && seq_narrow_q) ? !seq_half_q : seq_half_q;
  wire adv_loaded = req_mload_q || mask_loaded_q;
  wire [1:0] adv_group = req_mload_q ? req_group_q : mask_group_q;

  // REQUEST
  wire first_ready = !ex_busy_o && !stg_empty_q;

  assign gr_rd_en_o = seq_valid_q ? req_rd_en_q : stg_rd_en_q;
  assign gr_rd_addr_o = seq_valid_q ? req_rd_addr_q : stg_rd_addr_q;
  assign gr_rd_chk_o = seq_valid_q ? req_rd_chk_q : stg_rd_chk_q;
  assign gr_wr_en_o = (seq_valid_q && req_write_q) || (first_ready && stg_write_q);
  assign gr_wr_addr_o = seq_valid_q ? req_wr_addr_q : stg_wr_addr_q;
  assign gr_rob_o = seq_valid_q ? seq_rob_q : ds_rob_i;
  assign gr_prod_o = seq_valid_q ? seq_prod_q : ds_prod_i;

  assign grant = seq_grant || first_grant;

  // REWIND
  assign drop_rd = rp_squash_i || rewind_ex || flush_i;
  assign ex_live = ex_valid_q && !rp_kill_i && !flush_i;

  wire [       IDX_W-1:0] back_idx = rewind_ex ? ex_seq_idx_q : rd_seq_idx_q;
  wire                    back_half = rewind_ex ? ex_seq_half_q : rd_seq_half_q;
  wire                    back_loaded = rewind_ex ? ex_seq_loaded_q : rd_seq_loaded_q;
  wire [             1:0] back_group = rewind_ex ? ex_seq_group_q : rd_seq_group_q;

  // instruction of the micro-op rewound to
  wire [    RGV_OP_W-1:0] back_op;
  wire                    back_widen;
  wire                    back_narrow;
  wire                    back_cmp;
  wire                    back_masked;
  wire [  RGV_OPND_W-1:0] back_opnd;
  wire                    back_wide_vs2;
  wire [   RGV_REG_W-1:0] back_vd;
  wire [   RGV_REG_W-1:0] back_vs1;
  wire [   RGV_REG_W-1:0] back_vs2;
  wire [    RGV_XLEN-1:0] unused_back_scalar;
  wire [   RGV_SEW_W-1:0] back_sew;
  wire [    RGV_VL_W-1:0] back_vl;
  wire [RGV_VSTART_W-1:0] back_vstart;
  wire [  RGV_VXRM_W-1:0] unused_back_vxrm;
  wire [   RGV_ROB_W-1:0] unused_back_rob;
  wire [   RGV_CHK_W-1:0] back_chk;
  wire [   RGV_NUNIT-1:0] unused_back_prod;
  wire [       IDX_W-1:0] back_last;
  wire [       IDX_W-1:0] unused_back_first_idx;
  wire                    unused_back_zero;
  wire [     FIRST_W-1:0] unused_back_first;

  assign {
    back_op,
    back_widen,
    back_narrow,
    back_cmp,
    back_masked,
    back_opnd,
    back_wide_vs2,
    back_vd,
    back_vs1,
    back_vs2,
    unused_back_scalar,
    back_sew,
    back_vl,
    back_vstart,
    unused_back_vxrm,
    unused_back_rob,
    back_chk,
    unused_back_prod,
    back_last,
    unused_back_first_idx,
    unused_back_zero,
    unused_back_first
  } = back_fields;

  rgv_alu_req u_req (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .ds_valid_i(ds_valid_i),
      .rewind_i(rewind),
      .first_grant_i(first_grant),
      .seq_grant_i(seq_grant),
      .young_start_i(young_start),
      .seq_widen_i(seq_widen_q),
      .seq_narrow_i(seq_narrow_q),
      .seq_cmp_i(seq_cmp_q),
      .seq_op_i(seq_op_q),
      .seq_masked_i(seq_masked_q),
      .seq_opnd_i(seq_opnd_q),
      .seq_wide_vs2_i(seq_wide_vs2_q),
      .seq_vd_i(seq_vd_q),
      .seq_vs1_i(seq_vs1_q),
      .seq_vs2_i(seq_vs2_q),
      .seq_sew_i(seq_sew_q),
      .seq_chk_i(seq_chk_q),
      .seq_vstart_i(seq_vstart_q),
      .seq_vl_i(seq_vl_q),
      .seq_last_i(seq_last_q),
      .back_widen_i(back_widen),
      .back_narrow_i(back_narrow),
      .back_cmp_i(back_cmp),
      .back_op_i(back_op),
      .back_masked_i(back_masked),
      .back_opnd_i(back_opnd),
      .back_wide_vs2_i(back_wide_vs2),
      .back_vd_i(back_vd),
      .back_vs1_i(back_vs1),
      .back_vs2_i(back_vs2),
      .back_sew_i(back_sew),
      .back_chk_i(back_chk),
      .back_vstart_i(back_vstart),
      .back_vl_i(back_vl),
      .back_last_i(back_last),
      .seq_idx_i(seq_idx_q),
      .seq_half_i(seq_half_q),
      .mask_loaded_i(mask_loaded_q),
      .mask_group_i(mask_group_q),
      .adv_idx_i(adv_idx),
      .adv_half_i(adv_half),
      .adv_loaded_i(adv_loaded),
      .adv_group_i(adv_group),
      .back_idx_i(back_idx),
      .back_half_i(back_half),
      .back_loaded_i(back_loaded),
      .back_group_i(back_group),
      .second_rd_en_i(second_rd_en),
      .second_rd_addr_i(second_rd_addr),
      .second_rd_chk_i(second_rd_chk),
      .second_write_i(second_write),
      .second_wr_addr_i(second_wr_addr),
      .second_mload_i(second_mload),
      .second_last_i(second_last),
      .second_uop_group_i(second_uop_group),
      .stg_rd_en_i(stg_rd_en_q),
      .stg_rd_addr_i(stg_rd_addr_q),
      .stg_rd_chk_i(stg_rd_chk_q),
      .stg_write_i(stg_write_q),
      .stg_wr_addr_i(stg_wr_addr_q),
      .stg_masked_i(stg_masked_q),
      .stg_last_i(stg_last_q),
      .stg_group_i(stg_group_q),
      .young_rd_en_i(young_rd_en),
      .young_rd_addr_i(young_rd_addr),
      .young_rd_chk_i(young_rd_chk),
      .young_write_i(young_write),
      .young_wr_addr_i(young_wr_addr),
      .young_mload_i(young_mload),
      .young_last_i(young_last),
      .young_group_i(young_group),
      .req_rd_en_o(req_rd_en_q),
      .req_rd_addr_o(req_rd_addr_q),
      .req_rd_chk_o(req_rd_chk_q),
      .req_write_o(req_write_q),
      .req_mload_o(req_mload_q),
      .req_last_o(req_last_q),
      .req_group_o(req_group_q),
      .req_wr_addr_o(req_wr_addr_q),
      .uop_mload_o(uop_mload),
      .uop_last_o(uop_last),
      .uop_write_o(uop_write),
      .uop_base_o(uop_base),
      .uop_end_o(uop_end),
      .uop_body_o(uop_body)
  );

  // CONTROL OF THE TWO CONTEXTS

  rgv_context #(
      .UNIT    (UNIT),
      .CTX_W   (CTX_W),
      .ROB_LO  (ROB_LO),
      .ZERO_BIT(ZERO_BIT)
  ) u_context (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .ds_valid_i         (ds_valid_i),
      .ds_ctx_i           (stg_ctx),
      .ds_work_i          (!stg_empty_q),
      .ds_single_i        (stg_single_q),
      .ds_write_i         (stg_write_q),
      .ds_rob_i           (ds_rob_i),
      .ds_vstart_i        (stg_vstart_q),
      .ds_war_valid_i     (ds_war_valid_i),
      .ds_war_rob_i       (ds_war_rob_i),
      .ds_first_hold_i    (ds_first_hold_i),
      .ex_busy_o          (ex_busy_o),
      .ex_idle_o          (ex_idle_o),
      .take_ctx_o         (take_ctx),
      .seq_valid_o        (seq_valid_q),
      .seq_ctx_o          (seq_ctx_q),
      .seq_fields_o       (seq_fields),
      .young_fields_o     (young_fields),
      .seq_pos_i          (seq_idx_q),
      .seq_last_i         (req_last_q && !req_mload_q),
      .seq_write_i        (req_write_q),
      .gr_req_o           (gr_req_o),
      .gr_first_o         (gr_first_o),
      .gr_wr_ok_o         (gr_wr_ok_o),
      .gr_gnt_i           (gr_gnt_i),
      .first_grant_o      (first_grant),
      .seq_grant_o        (seq_grant),
      .last_grant_o       (unused_last_grant),
      .young_start_o      (young_start),
      .rd_uop_i           (rd_valid_q),
      .rd_ctx_i           (rd_ctx_q),
      .ex_uop_i           (ex_valid_q),
      .ex_ctx_i           (ex_ctx_q),
      .rp_kill_i          (rp_kill_i),
      .rp_squash_i        (rp_squash_i),
      .rewind_o           (rewind),
      .rewind_ex_o        (rewind_ex),
      .back_fields_o      (back_fields),
      .wb_write_i         (wb_write_q),
      .wb_last_i          (wb_last_q),
      .wb_ctx_i           (wb_ctx_q),
      .wb_rob_i           (wb_rob_q),
      .wb_end_i           (wb_end_q),
      .rp_wbkill_i        (rp_wbkill_i),
      .cpl_valid_o        (cpl_valid_o),
      .cpl_rob_o          (cpl_rob_o),
      .cpl_valid_i        (cpl_valid_i),
      .cpl_rob_i          (cpl_rob_i),
      .ex_pub_valid_o     (ex_pub_valid_o),
      .ex_pub_rob_o       (ex_pub_rob_o),
      .ex_pub_pos_o       (ex_pub_pos_o),
      .ex_pub_done_valid_o(ex_pub_done_valid_o),
      .ex_pub_done_rob_o  (ex_pub_done_rob_o),
      .ex_pub_valid_i     (ex_pub_valid_i),
      .ex_pub_rob_i       (ex_pub_rob_i),
      .ex_pub_pos_i       (ex_pub_pos_i),
      .ex_pub_done_valid_i(ex_pub_done_valid_i),
      .ex_pub_done_rob_i  (ex_pub_done_rob_i),
      .stop_valid_o       (stop_valid_o),
      .stop_rob_o         (stop_rob_o),
      .stop_vstart_o      (stop_vstart_o)
  );

  // SEQUENCER
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_idx_q <= {IDX_W{1'b0}};
      seq_half_q <= 1'b0;
      mask_loaded_q <= 1'b0;
      mask_group_q <= 2'd0;
    end else if (flush_i) begin
      mask_loaded_q <= 1'b0;
    end else begin
      if (rewind) begin
        seq_idx_q <= back_idx;
        seq_half_q <= back_half;
        mask_loaded_q <= back_loaded;
        mask_group_q <= back_group;
      end else if (ds_valid_i) begin
        mask_group_q <= stg_group_q;

        // the sequencer starts at the second micro-op when the first won its grant
        if (first_grant) begin
          seq_idx_q <= second_idx;
          seq_half_q <= second_half;
          mask_loaded_q <= second_loaded;
        end else begin
          seq_idx_q <= stg_first_idx_q;
          seq_half_q <= 1'b0;
          mask_loaded_q <= 1'b0;
        end
      end else if (young_start) begin
        seq_idx_q <= young_first_idx;
        seq_half_q <= 1'b0;
        mask_loaded_q <= 1'b0;
        mask_group_q <= young_group;
      end else if (seq_grant) begin
        seq_idx_q <= adv_idx;
        seq_half_q <= adv_half;
        mask_loaded_q <= adv_loaded;
        mask_group_q <= adv_group;
      end
    end
  end

endmodule
