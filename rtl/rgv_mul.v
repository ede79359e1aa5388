// Raglan-VPU multiply unit: sequencer, pipeline control, mask buffer and write-back registers.
`include "rgv_widths.vh"

module rgv_mul (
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
    // micro-op request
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

  localparam integer EG_BYTES = RGV_EG_BYTES;
  localparam integer EGA_W = RGV_EGA_W;
  localparam integer REG_W = RGV_REG_W;
  localparam integer ROB_W = RGV_ROB_W;
  localparam integer VL_W = RGV_VL_W;
  localparam integer VSTART_W = RGV_VSTART_W;
  localparam integer XLEN = RGV_XLEN;
  localparam integer GEG_W = RGV_GEG_W;  // element group within an LMUL 8 group
  localparam integer MOFF_W = 5;  // mask window offset, in 4-bit steps
  localparam integer END_W = VSTART_W + 1;  // element after a destination group, up to 512

  // The instruction's fields come from the staging bus, so the dispatch bus gives only
  // the valid, the ROB index and the producer units. The multiply unit has no .wv form
  // and finds its element groups from vl, not LMUL.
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
    st_wide_vs2_i,
    st_lmul_i
  };

  localparam integer REQ_W = 3 + 3 + 3 * EGA_W + 1 + EGA_W;  // request fields of one micro-op

  // STAGING
  wire [REG_W-1:0] stg_vd_q;
  wire [REG_W-1:0] stg_vs1_q;
  wire [REG_W-1:0] stg_vs2_q;
  wire [1:0] stg_sew_q;
  wire [VL_W-1:0] stg_vl_q;
  wire [VSTART_W-1:0] stg_vstart_q;
  wire [1:0] stg_vxrm_q;
  wire [3:0] stg_chk_q;
  wire stg_masked_q;
  wire stg_wide_q;
  wire stg_acc_q;
  wire stg_a_signed_q;
  wire stg_b_signed_q;
  wire stg_high_q;
  wire stg_sub_q;
  wire stg_smul_q;
  wire stg_vx_q;
  wire [1:0] stg_eew_q;
  wire stg_work_q;
  wire [GEG_W-1:0] stg_first_eg_q;
  wire [GEG_W-1:0] stg_last_eg_q;
  wire [XLEN-1:0] stg_scalar_rep_q;
  wire [REQ_W-1:0] stg_request_q;
  wire [GEG_W-1:0] second_eg;
  wire [REQ_W-1:0] second_request;

  rgv_mul_stage u_stage (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .ds_valid_i(ds_valid_i),
      .st_valid_i(st_valid_i),
      .st_op_i(st_op_i),
      .st_masked_i(st_masked_i),
      .st_opnd_i(st_opnd_i),
      .st_vd_i(st_vd_i),
      .st_vs1_i(st_vs1_i),
      .st_vs2_i(st_vs2_i),
      .st_scalar_i(st_scalar_i),
      .st_sew_i(st_sew_i),
      .st_vl_i(st_vl_i),
      .st_vstart_i(st_vstart_i),
      .st_vxrm_i(st_vxrm_i),
      .st_chk_i(st_chk_i),
      .stg_vd_o(stg_vd_q),
      .stg_vs1_o(stg_vs1_q),
      .stg_vs2_o(stg_vs2_q),
      .stg_sew_o(stg_sew_q),
      .stg_vl_o(stg_vl_q),
      .stg_vstart_o(stg_vstart_q),
      .stg_vxrm_o(stg_vxrm_q),
      .stg_chk_o(stg_chk_q),
      .stg_masked_o(stg_masked_q),
      .stg_wide_o(stg_wide_q),
      .stg_acc_o(stg_acc_q),
      .stg_a_signed_o(stg_a_signed_q),
      .stg_b_signed_o(stg_b_signed_q),
      .stg_high_o(stg_high_q),
      .stg_sub_o(stg_sub_q),
      .stg_smul_o(stg_smul_q),
      .stg_vx_o(stg_vx_q),
      .stg_eew_o(stg_eew_q),
      .stg_work_o(stg_work_q),
      .stg_first_eg_o(stg_first_eg_q),
      .stg_last_eg_o(stg_last_eg_q),
      .stg_scalar_rep_o(stg_scalar_rep_q),
      .stg_request_o(stg_request_q),
      .second_eg_o(second_eg),
      .second_request_o(second_request)
  );

  // PIPELINE STAGES
  // The RD and EX1 stages carry each micro-op's context, element group and mask-load
  // flag, which is all the sequencer state it was granted from.
  wire rd_valid_q;
  wire rd_ctx_q;
  wire rd_mload_q;
  wire rd_wr_q;
  wire [GEG_W-1:0] rd_eg_q;
  wire ex1_valid_q;
  wire ex1_ctx_q;
  wire ex1_mload_q;
  wire ex1_wr_q;
  wire [GEG_W-1:0] ex1_eg_q;
  wire wb_last_q;
  wire wb_ctx_q;
  wire [ROB_W-1:0] wb_rob_q;
  wire [END_W-1:0] wb_end_q;
  wire wb_wr_q;

  // SEQUENCER
  wire ex1_live;
  wire first_gnt;
  wire first_single;
  wire ins_a_signed_q;
  wire ins_acc_q;
  wire ins_b_signed_q;
  wire ins_high_q;
  wire ins_masked_q;
  wire [ROB_W-1:0] ins_rob_q;
  wire [XLEN-1:0] ins_scalar_q;
  wire [1:0] ins_sew_q;
  wire ins_smul_q;
  wire ins_sub_q;
  wire ins_vx_q;
  wire [1:0] ins_vxrm_q;
  wire ins_wide_q;
  wire [MOFF_W-1:0] mask_offset;
  wire rd_drop;
  wire rewind;
  wire seq_active_q;
  wire seq_ctx_q;
  wire seq_gnt;
  wire seq_last_uop;
  wire take_ctx;
  wire [EG_BYTES-1:0] uop_body;
  wire [1:0] uop_eew;
  wire [GEG_W-1:0] uop_eg;
  wire [END_W-1:0] uop_end;
  wire uop_mload;
  rgv_mul_seq u_seq (
      .clk_i(clk_i),
      .cpl_rob_i(cpl_rob_i),
      .cpl_valid_i(cpl_valid_i),
      .ds_first_hold_i(ds_first_hold_i),
      .ds_prod_i(ds_prod_i),
      .ds_rob_i(ds_rob_i),
      .ds_valid_i(ds_valid_i),
      .ds_war_rob_i(ds_war_rob_i),
      .ds_war_valid_i(ds_war_valid_i),
      .ex1_ctx_q(ex1_ctx_q),
      .ex1_eg_q(ex1_eg_q),
      .ex1_mload_q(ex1_mload_q),
      .ex1_valid_q(ex1_valid_q),
      .ex1_wr_q(ex1_wr_q),
      .ex_pub_done_rob_i(ex_pub_done_rob_i),
      .ex_pub_done_valid_i(ex_pub_done_valid_i),
      .ex_pub_pos_i(ex_pub_pos_i),
      .ex_pub_rob_i(ex_pub_rob_i),
      .ex_pub_valid_i(ex_pub_valid_i),
      .flush_i(flush_i),
      .gr_gnt_i(gr_gnt_i),
      .rd_ctx_q(rd_ctx_q),
      .rd_eg_q(rd_eg_q),
      .rd_mload_q(rd_mload_q),
      .rd_valid_q(rd_valid_q),
      .rd_wr_q(rd_wr_q),
      .rp_kill_i(rp_kill_i),
      .rp_squash_i(rp_squash_i),
      .rp_wbkill_i(rp_wbkill_i),
      .rst_ni(rst_ni),
      .second_eg(second_eg),
      .second_request(second_request),
      .stg_a_signed_q(stg_a_signed_q),
      .stg_acc_q(stg_acc_q),
      .stg_b_signed_q(stg_b_signed_q),
      .stg_chk_q(stg_chk_q),
      .stg_eew_q(stg_eew_q),
      .stg_first_eg_q(stg_first_eg_q),
      .stg_high_q(stg_high_q),
      .stg_last_eg_q(stg_last_eg_q),
      .stg_masked_q(stg_masked_q),
      .stg_request_q(stg_request_q),
      .stg_scalar_rep_q(stg_scalar_rep_q),
      .stg_sew_q(stg_sew_q),
      .stg_smul_q(stg_smul_q),
      .stg_sub_q(stg_sub_q),
      .stg_vd_q(stg_vd_q),
      .stg_vl_q(stg_vl_q),
      .stg_vs1_q(stg_vs1_q),
      .stg_vs2_q(stg_vs2_q),
      .stg_vstart_q(stg_vstart_q),
      .stg_vx_q(stg_vx_q),
      .stg_vxrm_q(stg_vxrm_q),
      .stg_wide_q(stg_wide_q),
      .stg_work_q(stg_work_q),
      .wb_ctx_q(wb_ctx_q),
      .wb_end_q(wb_end_q),
      .wb_last_q(wb_last_q),
      .wb_rob_q(wb_rob_q),
      .wb_wr_q(wb_wr_q),
      .cpl_rob_o(cpl_rob_o),
      .cpl_valid_o(cpl_valid_o),
      .ex1_live(ex1_live),
      .ex_busy_o(ex_busy_o),
      .ex_idle_o(ex_idle_o),
      .ex_pub_done_rob_o(ex_pub_done_rob_o),
      .ex_pub_done_valid_o(ex_pub_done_valid_o),
      .ex_pub_pos_o(ex_pub_pos_o),
      .ex_pub_rob_o(ex_pub_rob_o),
      .ex_pub_valid_o(ex_pub_valid_o),
      .first_gnt(first_gnt),
      .first_single(first_single),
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
      .ins_a_signed_q(ins_a_signed_q),
      .ins_acc_q(ins_acc_q),
      .ins_b_signed_q(ins_b_signed_q),
      .ins_high_q(ins_high_q),
      .ins_masked_q(ins_masked_q),
      .ins_rob_q(ins_rob_q),
      .ins_scalar_q(ins_scalar_q),
      .ins_sew_q(ins_sew_q),
      .ins_smul_q(ins_smul_q),
      .ins_sub_q(ins_sub_q),
      .ins_vx_q(ins_vx_q),
      .ins_vxrm_q(ins_vxrm_q),
      .ins_wide_q(ins_wide_q),
      .mask_offset(mask_offset),
      .rd_drop(rd_drop),
      .rewind(rewind),
      .seq_active_q(seq_active_q),
      .seq_ctx_q(seq_ctx_q),
      .seq_gnt(seq_gnt),
      .seq_last_uop(seq_last_uop),
      .stop_rob_o(stop_rob_o),
      .stop_valid_o(stop_valid_o),
      .stop_vstart_o(stop_vstart_o),
      .take_ctx(take_ctx),
      .uop_body(uop_body),
      .uop_eew(uop_eew),
      .uop_eg(uop_eg),
      .uop_end(uop_end),
      .uop_mload(uop_mload)
  );


  rgv_mul_pipe u_pipe (
      .clk_i(clk_i),
      .ds_a_signed(stg_a_signed_q),
      .ds_acc(stg_acc_q),
      .ds_b_signed(stg_b_signed_q),
      .ds_high(stg_high_q),
      .ds_masked_i(stg_masked_q),
      .ds_rob_i(ds_rob_i),
      .ds_scalar_rep(stg_scalar_rep_q),
      .ds_sew_i(stg_sew_q),
      .ds_smul(stg_smul_q),
      .ds_sub(stg_sub_q),
      .ds_vx(stg_vx_q),
      .ds_vxrm_i(stg_vxrm_q),
      .ds_wide(stg_wide_q),
      .ex1_live(ex1_live),
      .ex_opd_i(ex_opd_i),
      .first_ctx(take_ctx),
      .first_gnt(first_gnt),
      .first_single(first_single),
      .flush_i(flush_i),
      .ins_a_signed_q(ins_a_signed_q),
      .ins_acc_q(ins_acc_q),
      .ins_b_signed_q(ins_b_signed_q),
      .ins_high_q(ins_high_q),
      .ins_masked_q(ins_masked_q),
      .ins_rob_q(ins_rob_q),
      .ins_scalar_q(ins_scalar_q),
      .ins_sew_q(ins_sew_q),
      .ins_smul_q(ins_smul_q),
      .ins_sub_q(ins_sub_q),
      .ins_vx_q(ins_vx_q),
      .ins_vxrm_q(ins_vxrm_q),
      .ins_wide_q(ins_wide_q),
      .mask_offset(mask_offset),
      .rd_drop(rd_drop),
      .rewind(rewind),
      .rst_ni(rst_ni),
      .seq_active_q(seq_active_q),
      .seq_ctx_q(seq_ctx_q),
      .seq_gnt(seq_gnt),
      .seq_last_uop(seq_last_uop),
      .uop_body(uop_body),
      .uop_eew(uop_eew),
      .uop_eg(uop_eg),
      .uop_end(uop_end),
      .uop_mload(uop_mload),
      .ex1_ctx_q(ex1_ctx_q),
      .ex1_eg_q(ex1_eg_q),
      .ex1_mload_q(ex1_mload_q),
      .ex1_valid_q(ex1_valid_q),
      .ex1_wr_q(ex1_wr_q),
      .rd_ctx_q(rd_ctx_q),
      .rd_eg_q(rd_eg_q),
      .rd_mload_q(rd_mload_q),
      .rd_valid_q(rd_valid_q),
      .rd_wr_q(rd_wr_q),
      .sat_rob_o(sat_rob_o),
      .sat_valid_o(sat_valid_o),
      .wb_bmask_o(wb_bmask_o),
      .wb_data_o(wb_data_o),
      .wb_rob_q(wb_rob_q),
      .wb_ctx_q(wb_ctx_q),
      .wb_end_q(wb_end_q),
      .wb_wr_q(wb_wr_q),
      .wb_last_q(wb_last_q)
  );

endmodule
