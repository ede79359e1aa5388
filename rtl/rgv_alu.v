// Integer and fixed-point ALU: sequencer, read and execute pipeline, mask buffer and write-back.
`include "rgv_widths.vh"

module rgv_alu #(
    parameter integer UNIT = 0
) (
    input  wire                             clk_i,
    input  wire                             rst_ni,
    // dispatch
    input  wire                             ds_valid_i,
    output wire                             ex_busy_o,
    input  wire [            `RGV_OP_W-1:0] ds_op_i,
    input  wire                             ds_masked_i,
    input  wire [          `RGV_OPND_W-1:0] ds_opnd_i,
    input  wire                             ds_wide_vs2_i,
    input  wire [           `RGV_REG_W-1:0] ds_vd_i,
    input  wire [           `RGV_REG_W-1:0] ds_vs1_i,
    input  wire [           `RGV_REG_W-1:0] ds_vs2_i,
    input  wire [            `RGV_XLEN-1:0] ds_scalar_i,
    input  wire [           `RGV_SEW_W-1:0] ds_sew_i,
    input  wire [          `RGV_LMUL_W-1:0] ds_lmul_i,
    input  wire [            `RGV_VL_W-1:0] ds_vl_i,
    input  wire [        `RGV_VSTART_W-1:0] ds_vstart_i,
    input  wire [          `RGV_VXRM_W-1:0] ds_vxrm_i,
    input  wire [           `RGV_ROB_W-1:0] ds_rob_i,
    input  wire [           `RGV_CHK_W-1:0] ds_chk_i,
    input  wire [           `RGV_NUNIT-1:0] ds_prod_i,
    input  wire [             `RGV_NAL-1:0] ds_war_valid_i,
    input  wire [  `RGV_NAL*`RGV_ROB_W-1:0] ds_war_rob_i,
    input  wire                             ds_first_hold_i,
    output wire                             ex_idle_o,
    // staging
    input  wire                             st_valid_i,
    input  wire [            `RGV_OP_W-1:0] st_op_i,
    input  wire                             st_masked_i,
    input  wire [          `RGV_OPND_W-1:0] st_opnd_i,
    input  wire                             st_wide_vs2_i,
    input  wire [           `RGV_REG_W-1:0] st_vd_i,
    input  wire [           `RGV_REG_W-1:0] st_vs1_i,
    input  wire [           `RGV_REG_W-1:0] st_vs2_i,
    input  wire [            `RGV_XLEN-1:0] st_scalar_i,
    input  wire [           `RGV_SEW_W-1:0] st_sew_i,
    input  wire [          `RGV_LMUL_W-1:0] st_lmul_i,
    input  wire [            `RGV_VL_W-1:0] st_vl_i,
    input  wire [        `RGV_VSTART_W-1:0] st_vstart_i,
    input  wire [          `RGV_VXRM_W-1:0] st_vxrm_i,
    input  wire [           `RGV_CHK_W-1:0] st_chk_i,
    // micro-op request and grant
    output wire                             gr_req_o,
    output wire                             gr_first_o,
    output wire [             `RGV_NRD-1:0] gr_rd_en_o,
    output wire [      `RGV_RD_ADDRS_W-1:0] gr_rd_addr_o,
    output wire [             `RGV_NRD-1:0] gr_rd_chk_o,
    output wire                             gr_wr_en_o,
    output wire [           `RGV_EGA_W-1:0] gr_wr_addr_o,
    output wire [           `RGV_ROB_W-1:0] gr_rob_o,
    output wire [           `RGV_NUNIT-1:0] gr_prod_o,
    output wire                             gr_wr_ok_o,
    input  wire                             gr_gnt_i,
    // operands and write-back
    input  wire [         `RGV_OPNDS_W-1:0] ex_opd_i,
    output wire [            `RGV_EG_W-1:0] wb_data_o,
    output wire [            `RGV_EG_W-1:0] wb_bmask_o,
    output wire                             sat_valid_o,
    output wire [           `RGV_ROB_W-1:0] sat_rob_o,
    output wire                             cpl_valid_o,
    output wire [           `RGV_ROB_W-1:0] cpl_rob_o,
    // completions of every unit and positions of the aligned units
    input  wire [           `RGV_NUNIT-1:0] cpl_valid_i,
    input  wire [`RGV_NUNIT*`RGV_ROB_W-1:0] cpl_rob_i,
    output wire                             ex_pub_valid_o,
    output wire [           `RGV_ROB_W-1:0] ex_pub_rob_o,
    output wire [           `RGV_POS_W-1:0] ex_pub_pos_o,
    output wire                             ex_pub_done_valid_o,
    output wire [           `RGV_ROB_W-1:0] ex_pub_done_rob_o,
    input  wire [             `RGV_NAL-1:0] ex_pub_valid_i,
    input  wire [  `RGV_NAL*`RGV_ROB_W-1:0] ex_pub_rob_i,
    input  wire [  `RGV_NAL*`RGV_POS_W-1:0] ex_pub_pos_i,
    input  wire [             `RGV_NAL-1:0] ex_pub_done_valid_i,
    input  wire [  `RGV_NAL*`RGV_ROB_W-1:0] ex_pub_done_rob_i,
    // replay, trap and flush
    input  wire                             rp_kill_i,
    input  wire                             rp_squash_i,
    input  wire                             rp_wbkill_i,
    input  wire                             flush_i,
    output wire                             stop_valid_o,
    output wire [           `RGV_ROB_W-1:0] stop_rob_o,
    output wire [        `RGV_VSTART_W-1:0] stop_vstart_o
);

  `include "rgv_defines.vh"

  localparam integer ELEMS_W = 16;  // most elements in one micro-op
  localparam integer IDX_W = RGV_GEG_W;  // element group index within a register group
  localparam integer BASE_W = 9;  // element index of a micro-op's first element
  localparam integer END_W = RGV_VSTART_W + 1;  // element after a destination group, up to 512

  // The instruction's fields come from the staging bus, so the dispatch bus gives
  // only the valid, the ROB index and the producer units. vl never exceeds VLMAX,
  // so the group size is not needed.
  wire unused_inputs = &{
    1'b0,
    ds_op_i,
    ds_masked_i,
    ds_opnd_i,
    ds_wide_vs2_i,
    ds_vd_i,
    ds_vs1_i,
    ds_vs2_i,
    ds_scalar_i,
    ds_sew_i,
    ds_lmul_i,
    ds_vl_i,
    ds_vstart_i,
    ds_vxrm_i,
    ds_chk_i,
    st_lmul_i
  };

  // STAGING
  wire [RGV_OP_W-1:0] stg_op_q;
  wire stg_widen_q;
  wire stg_narrow_q;
  wire stg_cmp_q;
  wire stg_masked_q;
  wire [RGV_OPND_W-1:0] stg_opnd_q;
  wire stg_wide_vs2_q;
  wire [RGV_REG_W-1:0] stg_vd_q;
  wire [RGV_REG_W-1:0] stg_vs1_q;
  wire [RGV_REG_W-1:0] stg_vs2_q;
  wire [RGV_XLEN-1:0] stg_scalar_q;
  wire [RGV_SEW_W-1:0] stg_sew_q;
  wire [RGV_VL_W-1:0] stg_vl_q;
  wire [RGV_VSTART_W-1:0] stg_vstart_q;
  wire [RGV_VXRM_W-1:0] stg_vxrm_q;
  wire [RGV_CHK_W-1:0] stg_chk_q;
  wire stg_empty_q;
  wire [IDX_W-1:0] stg_first_idx_q;
  wire [IDX_W-1:0] stg_last_idx_q;
  wire stg_single_q;
  wire stg_last_q;
  wire stg_write_q;
  wire [RGV_NRD-1:0] stg_rd_en_q;
  wire [RGV_RD_ADDRS_W-1:0] stg_rd_addr_q;
  wire [RGV_NRD-1:0] stg_rd_chk_q;
  wire [RGV_EGA_W-1:0] stg_wr_addr_q;
  wire [BASE_W-1:0] stg_base_q;
  wire [END_W-1:0] stg_end_q;
  wire [1:0] stg_group_q;
  wire [ELEMS_W-1:0] stg_body;
  wire [IDX_W-1:0] second_idx;
  wire second_half;
  wire second_loaded;
  wire [RGV_NRD-1:0] second_rd_en;
  wire [RGV_RD_ADDRS_W-1:0] second_rd_addr;
  wire [RGV_NRD-1:0] second_rd_chk;
  wire second_write;
  wire [RGV_EGA_W-1:0] second_wr_addr;
  wire second_mload;
  wire second_last;
  wire [1:0] second_uop_group;

  rgv_alu_stage u_stage (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .ds_valid_i(ds_valid_i),
      .st_valid_i(st_valid_i),
      .st_op_i(st_op_i),
      .st_masked_i(st_masked_i),
      .st_opnd_i(st_opnd_i),
      .st_wide_vs2_i(st_wide_vs2_i),
      .st_vd_i(st_vd_i),
      .st_vs1_i(st_vs1_i),
      .st_vs2_i(st_vs2_i),
      .st_scalar_i(st_scalar_i),
      .st_sew_i(st_sew_i),
      .st_vl_i(st_vl_i),
      .st_vstart_i(st_vstart_i),
      .st_vxrm_i(st_vxrm_i),
      .st_chk_i(st_chk_i),
      .stg_op_o(stg_op_q),
      .stg_widen_o(stg_widen_q),
      .stg_narrow_o(stg_narrow_q),
      .stg_cmp_o(stg_cmp_q),
      .stg_masked_o(stg_masked_q),
      .stg_opnd_o(stg_opnd_q),
      .stg_wide_vs2_o(stg_wide_vs2_q),
      .stg_vd_o(stg_vd_q),
      .stg_vs1_o(stg_vs1_q),
      .stg_vs2_o(stg_vs2_q),
      .stg_scalar_o(stg_scalar_q),
      .stg_sew_o(stg_sew_q),
      .stg_vl_o(stg_vl_q),
      .stg_vstart_o(stg_vstart_q),
      .stg_vxrm_o(stg_vxrm_q),
      .stg_chk_o(stg_chk_q),
      .stg_empty_o(stg_empty_q),
      .stg_first_idx_o(stg_first_idx_q),
      .stg_last_idx_o(stg_last_idx_q),
      .stg_single_o(stg_single_q),
      .stg_last_o(stg_last_q),
      .stg_write_o(stg_write_q),
      .stg_rd_en_o(stg_rd_en_q),
      .stg_rd_addr_o(stg_rd_addr_q),
      .stg_rd_chk_o(stg_rd_chk_q),
      .stg_wr_addr_o(stg_wr_addr_q),
      .stg_base_o(stg_base_q),
      .stg_end_o(stg_end_q),
      .stg_group_o(stg_group_q),
      .stg_body_o(stg_body),
      .second_idx_o(second_idx),
      .second_half_o(second_half),
      .second_loaded_o(second_loaded),
      .second_rd_en_o(second_rd_en),
      .second_rd_addr_o(second_rd_addr),
      .second_rd_chk_o(second_rd_chk),
      .second_write_o(second_write),
      .second_wr_addr_o(second_wr_addr),
      .second_mload_o(second_mload),
      .second_last_o(second_last),
      .second_uop_group_o(second_uop_group)
  );

  // PIPELINE STAGES
  // Each micro-op carries its context and the sequencer state from before its grant, so
  // a rewind restores it exactly, mask-buffer bookkeeping included.
  wire                  rd_valid_q;
  wire                  rd_ctx_q;
  wire [     IDX_W-1:0] rd_seq_idx_q;
  wire                  rd_seq_half_q;
  wire                  rd_seq_loaded_q;
  wire [           1:0] rd_seq_group_q;
  wire                  ex_valid_q;
  wire                  ex_ctx_q;
  wire [     IDX_W-1:0] ex_seq_idx_q;
  wire                  ex_seq_half_q;
  wire                  ex_seq_loaded_q;
  wire [           1:0] ex_seq_group_q;
  wire                  wb_last_q;
  wire                  wb_ctx_q;
  wire [ RGV_ROB_W-1:0] wb_rob_q;
  wire [     END_W-1:0] wb_end_q;
  wire                  wb_write_q;

  // SEQUENCER
  wire                  drop_rd;
  wire                  ex_live;
  wire                  first_grant;
  wire                  grant;
  wire [           1:0] mask_group_q;
  wire                  mask_loaded_q;
  wire                  rewind;
  wire                  seq_ctx_q;
  wire                  seq_grant;
  wire                  seq_half_q;
  wire [     IDX_W-1:0] seq_idx_q;
  wire                  seq_masked_q;
  wire [  RGV_OP_W-1:0] seq_op_q;
  wire [RGV_OPND_W-1:0] seq_opnd_q;
  wire [ RGV_ROB_W-1:0] seq_rob_q;
  wire [  RGV_XLEN-1:0] seq_scalar_q;
  wire [ RGV_SEW_W-1:0] seq_sew_q;
  wire                  seq_valid_q;
  wire [RGV_VXRM_W-1:0] seq_vxrm_q;
  wire                  seq_wide_vs2_q;
  wire                  seq_widen_q;
  wire                  take_ctx;
  wire [    BASE_W-1:0] uop_base;
  wire [   ELEMS_W-1:0] uop_body;
  wire [     END_W-1:0] uop_end;
  wire                  uop_last;
  wire                  uop_mload;
  wire                  uop_write;

  rgv_alu_seq #(
      .UNIT(UNIT)
  ) u_seq (
      .clk_i(clk_i),
      .cpl_rob_i(cpl_rob_i),
      .cpl_valid_i(cpl_valid_i),
      .ds_first_hold_i(ds_first_hold_i),
      .ds_prod_i(ds_prod_i),
      .ds_rob_i(ds_rob_i),
      .ds_valid_i(ds_valid_i),
      .ds_war_rob_i(ds_war_rob_i),
      .ds_war_valid_i(ds_war_valid_i),
      .ex_ctx_q(ex_ctx_q),
      .ex_pub_done_rob_i(ex_pub_done_rob_i),
      .ex_pub_done_valid_i(ex_pub_done_valid_i),
      .ex_pub_pos_i(ex_pub_pos_i),
      .ex_pub_rob_i(ex_pub_rob_i),
      .ex_pub_valid_i(ex_pub_valid_i),
      .ex_seq_group_q(ex_seq_group_q),
      .ex_seq_half_q(ex_seq_half_q),
      .ex_seq_idx_q(ex_seq_idx_q),
      .ex_seq_loaded_q(ex_seq_loaded_q),
      .ex_valid_q(ex_valid_q),
      .flush_i(flush_i),
      .gr_gnt_i(gr_gnt_i),
      .rd_ctx_q(rd_ctx_q),
      .rd_seq_group_q(rd_seq_group_q),
      .rd_seq_half_q(rd_seq_half_q),
      .rd_seq_idx_q(rd_seq_idx_q),
      .rd_seq_loaded_q(rd_seq_loaded_q),
      .rd_valid_q(rd_valid_q),
      .rp_kill_i(rp_kill_i),
      .rp_squash_i(rp_squash_i),
      .rp_wbkill_i(rp_wbkill_i),
      .rst_ni(rst_ni),
      .second_half(second_half),
      .second_idx(second_idx),
      .second_last(second_last),
      .second_loaded(second_loaded),
      .second_mload(second_mload),
      .second_rd_addr(second_rd_addr),
      .second_rd_chk(second_rd_chk),
      .second_rd_en(second_rd_en),
      .second_uop_group(second_uop_group),
      .second_wr_addr(second_wr_addr),
      .second_write(second_write),
      .stg_chk_q(stg_chk_q),
      .stg_cmp_q(stg_cmp_q),
      .stg_empty_q(stg_empty_q),
      .stg_first_idx_q(stg_first_idx_q),
      .stg_group_q(stg_group_q),
      .stg_last_idx_q(stg_last_idx_q),
      .stg_last_q(stg_last_q),
      .stg_masked_q(stg_masked_q),
      .stg_narrow_q(stg_narrow_q),
      .stg_op_q(stg_op_q),
      .stg_opnd_q(stg_opnd_q),
      .stg_rd_addr_q(stg_rd_addr_q),
      .stg_rd_chk_q(stg_rd_chk_q),
      .stg_rd_en_q(stg_rd_en_q),
      .stg_scalar_q(stg_scalar_q),
      .stg_sew_q(stg_sew_q),
      .stg_single_q(stg_single_q),
      .stg_vd_q(stg_vd_q),
      .stg_vl_q(stg_vl_q),
      .stg_vs1_q(stg_vs1_q),
      .stg_vs2_q(stg_vs2_q),
      .stg_vstart_q(stg_vstart_q),
      .stg_vxrm_q(stg_vxrm_q),
      .stg_wide_vs2_q(stg_wide_vs2_q),
      .stg_widen_q(stg_widen_q),
      .stg_wr_addr_q(stg_wr_addr_q),
      .stg_write_q(stg_write_q),
      .wb_ctx_q(wb_ctx_q),
      .wb_end_q(wb_end_q),
      .wb_last_q(wb_last_q),
      .wb_rob_q(wb_rob_q),
      .wb_write_q(wb_write_q),
      .cpl_rob_o(cpl_rob_o),
      .cpl_valid_o(cpl_valid_o),
      .drop_rd(drop_rd),
      .ex_busy_o(ex_busy_o),
      .ex_idle_o(ex_idle_o),
      .ex_live(ex_live),
      .ex_pub_done_rob_o(ex_pub_done_rob_o),
      .ex_pub_done_valid_o(ex_pub_done_valid_o),
      .ex_pub_pos_o(ex_pub_pos_o),
      .ex_pub_rob_o(ex_pub_rob_o),
      .ex_pub_valid_o(ex_pub_valid_o),
      .first_grant(first_grant),
      .gr_first_o(gr_first_o),
      .gr_prod_o(gr_prod_o),
      .gr_rd_addr_o(gr_rd_addr_o),
      .gr_rd_chk_o(gr_rd_chk_o),
      .gr_rd_en_o(gr_rd_en_o),
      .gr_req_o(gr_req_o),
      .gr_rob_o(gr_rob_o),
      .gr_wr_addr_o(gr_wr_addr_o),
      .gr_wr_en_o(gr_wr_en_o),
      .gr_wr_ok_o(gr_wr_ok_o),
      .grant(grant),
      .mask_group_q(mask_group_q),
      .mask_loaded_q(mask_loaded_q),
      .rewind(rewind),
      .seq_ctx_q(seq_ctx_q),
      .seq_grant(seq_grant),
      .seq_half_q(seq_half_q),
      .seq_idx_q(seq_idx_q),
      .seq_masked_q(seq_masked_q),
      .seq_op_q(seq_op_q),
      .seq_opnd_q(seq_opnd_q),
      .seq_rob_q(seq_rob_q),
      .seq_scalar_q(seq_scalar_q),
      .seq_sew_q(seq_sew_q),
      .seq_valid_q(seq_valid_q),
      .seq_vxrm_q(seq_vxrm_q),
      .seq_wide_vs2_q(seq_wide_vs2_q),
      .seq_widen_q(seq_widen_q),
      .stop_rob_o(stop_rob_o),
      .stop_valid_o(stop_valid_o),
      .stop_vstart_o(stop_vstart_o),
      .take_ctx(take_ctx),
      .uop_base(uop_base),
      .uop_body(uop_body),
      .uop_end(uop_end),
      .uop_last(uop_last),
      .uop_mload(uop_mload),
      .uop_write(uop_write)
  );

  rgv_alu_pipe u_pipe (
      .clk_i(clk_i),
      .drop_rd(drop_rd),
      .ds_first_idx(stg_first_idx_q),
      .ds_masked_i(stg_masked_q),
      .ds_op_i(stg_op_q),
      .ds_opnd_i(stg_opnd_q),
      .ds_rob_i(ds_rob_i),
      .ds_scalar_i(stg_scalar_q),
      .ds_sew_i(stg_sew_q),
      .ds_vxrm_i(stg_vxrm_q),
      .ds_wide_vs2_i(stg_wide_vs2_q),
      .ds_widen(stg_widen_q),
      .ex_live(ex_live),
      .ex_opd_i(ex_opd_i),
      .first_base(stg_base_q),
      .first_ctx(take_ctx),
      .first_end(stg_end_q),
      .first_grant(first_grant),
      .first_mask_group(stg_group_q),
      .first_single(stg_single_q),
      .first_write(stg_write_q),
      .flush_i(flush_i),
      .grant(grant),
      .mask_group_q(mask_group_q),
      .mask_loaded_q(mask_loaded_q),
      .rewind(rewind),
      .rst_ni(rst_ni),
      .seq_ctx_q(seq_ctx_q),
      .seq_grant(seq_grant),
      .seq_half_q(seq_half_q),
      .seq_idx_q(seq_idx_q),
      .seq_masked_q(seq_masked_q),
      .seq_op_q(seq_op_q),
      .seq_opnd_q(seq_opnd_q),
      .seq_rob_q(seq_rob_q),
      .seq_scalar_q(seq_scalar_q),
      .seq_sew_q(seq_sew_q),
      .seq_vxrm_q(seq_vxrm_q),
      .seq_wide_vs2_q(seq_wide_vs2_q),
      .seq_widen_q(seq_widen_q),
      .uop_base(uop_base),
      .uop_body(seq_valid_q ? uop_body : stg_body),
      .uop_end(uop_end),
      .uop_last(uop_last),
      .uop_mload(uop_mload),
      .uop_write(uop_write),
      .ex_ctx_q(ex_ctx_q),
      .ex_seq_group_q(ex_seq_group_q),
      .ex_seq_half_q(ex_seq_half_q),
      .ex_seq_idx_q(ex_seq_idx_q),
      .ex_seq_loaded_q(ex_seq_loaded_q),
      .ex_valid_q(ex_valid_q),
      .rd_ctx_q(rd_ctx_q),
      .rd_seq_group_q(rd_seq_group_q),
      .rd_seq_half_q(rd_seq_half_q),
      .rd_seq_idx_q(rd_seq_idx_q),
      .rd_seq_loaded_q(rd_seq_loaded_q),
      .rd_valid_q(rd_valid_q),
      .sat_rob_o(sat_rob_o),
      .sat_valid_o(sat_valid_o),
      .wb_bmask_o(wb_bmask_o),
      .wb_data_o(wb_data_o),
      .wb_ctx_q(wb_ctx_q),
      .wb_last_q(wb_last_q),
      .wb_end_q(wb_end_q),
      .wb_rob_q(wb_rob_q),
      .wb_write_q(wb_write_q)
  );

endmodule
