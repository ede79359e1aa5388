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
  localparam integer NU = RGV_NUNIT;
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

  // CONTEXTS
  // Each context holds one instruction with its fields, ROB index and the request of its
  // first micro-op, which a younger instruction restarts from after a rewind into the
  // older one.
  localparam integer INS_W = 3 * REG_W + XLEN + 2 + 2 + VL_W + VSTART_W + 2 + ROB_W + 4 + NU + 9 + 2 * GEG_W + 1;
  localparam integer CTX_W = INS_W + REQ_W;
  localparam integer ZERO_BIT = REQ_W;  // the instruction has no micro-op
  localparam integer ROB_LO = REQ_W + 1 + 2 * GEG_W + 9 + NU + 4;

  wire [CTX_W-1:0] stg_ctx = {
    stg_vd_q,
    stg_vs1_q,
    stg_vs2_q,
    stg_scalar_rep_q,
    stg_sew_q,
    stg_eew_q,
    stg_vl_q,
    stg_vstart_q,
    stg_vxrm_q,
    ds_rob_i,
    stg_chk_q,
    ds_prod_i,
    stg_masked_q,
    stg_vx_q,
    stg_wide_q,
    stg_acc_q,
    stg_sub_q,
    stg_smul_q,
    stg_high_q,
    stg_a_signed_q,
    stg_b_signed_q,
    stg_last_eg_q,
    stg_first_eg_q,
    !stg_work_q,
    stg_request_q
  };

  wire take_ctx;
  wire seq_active_q;  // the sequenced context has micro-ops left to grant
  wire seq_ctx_q;
  wire [CTX_W-1:0] seq_fields;
  wire [CTX_W-1:0] young_fields;
  wire first_gnt;
  wire seq_gnt;
  wire last_gnt;
  wire young_start;
  wire rewind;
  wire rewind_ex;
  wire [CTX_W-1:0] back_fields;

  // SEQUENCER STATE
  reg seq_mload_q;  // next micro-op loads the mask buffer
  reg [GEG_W-1:0] seq_eg_q;
  reg [REQ_W-1:0] req_q;  // request fields of the micro-op on offer

  // sequenced instruction
  wire [REG_W-1:0] ins_vd_q;
  wire [REG_W-1:0] ins_vs1_q;
  wire [REG_W-1:0] ins_vs2_q;
  wire [XLEN-1:0] ins_scalar_q;
  wire [1:0] ins_sew_q;
  wire [1:0] ins_eew_q;
  wire [VL_W-1:0] ins_vl_q;
  wire [VSTART_W-1:0] ins_vstart_q;
  wire [1:0] ins_vxrm_q;
  wire [ROB_W-1:0] ins_rob_q;
  wire [3:0] ins_chk_q;
  wire [NU-1:0] ins_prod_q;
  wire ins_masked_q;
  wire ins_vx_q;
  wire ins_wide_q;
  wire ins_acc_q;
  wire ins_sub_q;
  wire ins_smul_q;
  wire ins_high_q;
  wire ins_a_signed_q;
  wire ins_b_signed_q;
  wire [GEG_W-1:0] seq_last_eg_q;
  wire [GEG_W-1:0] unused_ins_first_eg;
  wire unused_ins_zero;
  wire [REQ_W-1:0] unused_ins_request;

  assign {
    ins_vd_q,
    ins_vs1_q,
    ins_vs2_q,
    ins_scalar_q,
    ins_sew_q,
    ins_eew_q,
    ins_vl_q,
    ins_vstart_q,
    ins_vxrm_q,
    ins_rob_q,
    ins_chk_q,
    ins_prod_q,
    ins_masked_q,
    ins_vx_q,
    ins_wide_q,
    ins_acc_q,
    ins_sub_q,
    ins_smul_q,
    ins_high_q,
    ins_a_signed_q,
    ins_b_signed_q,
    seq_last_eg_q,
    unused_ins_first_eg,
    unused_ins_zero,
    unused_ins_request
  } = seq_fields;

  // younger context and its first micro-op
  wire [REQ_W-1:0] young_request = young_fields[REQ_W-1:0];
  wire unused_young_zero = young_fields[ZERO_BIT];
  wire [GEG_W-1:0] young_first_eg = young_fields[ZERO_BIT+GEG_W:ZERO_BIT+1];
  wire young_masked = young_fields[CTX_W-INS_W+1+2*GEG_W+8];
  wire unused_young_fields = &{1'b0, young_fields[CTX_W-1:CTX_W-INS_W+1+2*GEG_W+9],
                               young_fields[CTX_W-INS_W+1+2*GEG_W+7:ZERO_BIT+GEG_W+1]};

  // REQUEST STATE
  wire seq_last_uop = ~seq_mload_q & (seq_eg_q == seq_last_eg_q);
  wire first_single = ~stg_masked_q & (stg_first_eg_q == stg_last_eg_q);
  wire [GEG_W-1:0] seq_next_eg = seq_eg_q + {{(GEG_W - 1) {1'b0}}, 1'b1};
  reg seq_next_mask_edge;

  // a new v0 element group starts every 128 elements
  always @(*) begin
    case (ins_eew_q)
      RGV_SEW_8: seq_next_mask_edge = (seq_next_eg[2:0] == 3'd0);
      RGV_SEW_16: seq_next_mask_edge = (seq_next_eg[3:0] == 4'd0);
      default: seq_next_mask_edge = 1'b0;
    endcase
  end

  // REWIND
  // The RD and EX1 stages carry each micro-op's context, element group and mask-load
  // flag, which is all the sequencer state it was granted from. A killed micro-op in EX1
  // takes the younger one in RD with it.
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

  wire rd_uop = rd_valid_q & (rd_wr_q | rd_mload_q);
  wire ex1_uop = ex1_wr_q | ex1_mload_q;
  wire rd_drop = flush_i | (rd_uop & (rp_squash_i | rewind_ex));
  wire ex1_live = ex1_valid_q & ~(rp_kill_i & ex1_uop) & ~flush_i;
  wire [GEG_W-1:0] back_eg = rewind_ex ? ex1_eg_q : rd_eg_q;
  wire back_mload = rewind_ex ? ex1_mload_q : rd_mload_q;

  // instruction of the micro-op rewound to
  wire [REG_W-1:0] back_vd;
  wire [REG_W-1:0] back_vs1;
  wire [REG_W-1:0] back_vs2;
  wire [XLEN+2-1:0] unused_back_scalar_sew;
  wire [1:0] back_eew;
  wire [VL_W+VSTART_W+2+ROB_W-1:0] unused_back_range;
  wire [3:0] back_chk;
  wire [NU-1:0] unused_back_prod;
  wire unused_back_masked;
  wire back_vx;
  wire back_wide;
  wire back_acc;
  wire [4:0] unused_back_kind;
  wire [2*GEG_W+1+REQ_W-1:0] unused_back_first;

  assign {
    back_vd,
    back_vs1,
    back_vs2,
    unused_back_scalar_sew,
    back_eew,
    unused_back_range,
    back_chk,
    unused_back_prod,
    unused_back_masked,
    back_vx,
    back_wide,
    back_acc,
    unused_back_kind,
    unused_back_first
  } = back_fields;

  // NEXT REQUESTS
  // Each is computed from registered state, and the grant, a rewind or the dispatch
  // only picks one of them.
  wire [GEG_W-1:0] adv_eg = seq_mload_q ? seq_eg_q : seq_next_eg;
  wire adv_mload = ~seq_mload_q & ins_masked_q & seq_next_mask_edge;
  wire [REQ_W-1:0] adv_request;
  wire [REQ_W-1:0] back_request;

  rgv_mul_req u_adv (
      .eg_i(adv_eg),
      .mload_i(adv_mload),
      .eew_i(ins_eew_q),
      .wide_i(ins_wide_q),
      .acc_i(ins_acc_q),
      .vx_i(ins_vx_q),
      .chk_i(ins_chk_q),
      .vs2_i(ins_vs2_q),
      .vs1_i(ins_vs1_q),
      .vd_i(ins_vd_q),
      .request_o(adv_request)
  );

  rgv_mul_req u_back (
      .eg_i(back_eg),
      .mload_i(back_mload),
      .eew_i(back_eew),
      .wide_i(back_wide),
      .acc_i(back_acc),
      .vx_i(back_vx),
      .chk_i(back_chk),
      .vs2_i(back_vs2),
      .vs1_i(back_vs1),
      .vd_i(back_vd),
      .request_o(back_request)
  );

  // CONTROL OF THE TWO CONTEXTS
  wire wb_last_q;
  wire wb_ctx_q;
  wire [ROB_W-1:0] wb_rob_q;
  wire [END_W-1:0] wb_end_q;
  wire wb_wr_q;

  rgv_context #(
      .UNIT    (RGV_UNIT_MUL),
      .CTX_W   (CTX_W),
      .ROB_LO  (ROB_LO),
      .ZERO_BIT(ZERO_BIT)
  ) u_context (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .ds_valid_i         (ds_valid_i),
      .ds_ctx_i           (stg_ctx),
      .ds_work_i          (stg_work_q),
      .ds_single_i        (first_single),
      .ds_write_i         (stg_request_q[EGA_W]),
      .ds_rob_i           (ds_rob_i),
      .ds_vstart_i        (stg_vstart_q),
      .ds_war_valid_i     (ds_war_valid_i),
      .ds_war_rob_i       (ds_war_rob_i),
      .ds_first_hold_i    (ds_first_hold_i),
      .ex_busy_o          (ex_busy_o),
      .ex_idle_o          (ex_idle_o),
      .take_ctx_o         (take_ctx),
      .seq_valid_o        (seq_active_q),
      .seq_ctx_o          (seq_ctx_q),
      .seq_fields_o       (seq_fields),
      .young_fields_o     (young_fields),
      .seq_pos_i          (seq_eg_q),
      .seq_last_i         (seq_last_uop),
      .seq_write_i        (req_q[EGA_W]),
      .gr_req_o           (gr_req_o),
      .gr_first_o         (gr_first_o),
      .gr_wr_ok_o         (gr_wr_ok_o),
      .gr_gnt_i           (gr_gnt_i),
      .first_grant_o      (first_gnt),
      .seq_grant_o        (seq_gnt),
      .last_grant_o       (last_gnt),
      .young_start_o      (young_start),
      .rd_uop_i           (rd_uop),
      .rd_ctx_i           (rd_ctx_q),
      .ex_uop_i           (ex1_uop),
      .ex_ctx_i           (ex1_ctx_q),
      .rp_kill_i          (rp_kill_i),
      .rp_squash_i        (rp_squash_i),
      .rewind_o           (rewind),
      .rewind_ex_o        (rewind_ex),
      .back_fields_o      (back_fields),
      .wb_write_i         (wb_wr_q),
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
      seq_mload_q <= 1'b0;
      seq_eg_q    <= {GEG_W{1'b0}};
      req_q       <= {REQ_W{1'b0}};
    end else if (!flush_i) begin
      if (rewind) begin
        seq_eg_q    <= back_eg;
        seq_mload_q <= back_mload;
        req_q       <= back_request;
      end else if (ds_valid_i) begin
        seq_mload_q <= stg_masked_q & ~first_gnt;
        seq_eg_q    <= first_gnt ? second_eg : stg_first_eg_q;
        req_q       <= first_gnt ? second_request : stg_request_q;
      end else if (young_start) begin
        seq_mload_q <= young_masked;
        seq_eg_q    <= young_first_eg;
        req_q       <= young_request;
      end else if (seq_gnt && !last_gnt) begin
        seq_eg_q    <= adv_eg;
        seq_mload_q <= adv_mload;
        req_q       <= adv_request;
      end
    end
  end

  // MICRO-OP ON OFFER
  // The staged first micro-op while the unit can take one, or the sequencer's present one.
  wire [GEG_W-1:0] uop_eg = seq_active_q ? seq_eg_q : stg_first_eg_q;
  wire [1:0] uop_eew = seq_active_q ? ins_eew_q : stg_eew_q;
  wire uop_mload = seq_active_q ? seq_mload_q : stg_masked_q;
  wire [MOFF_W-1:0] mask_offset;

  // 4-bit window offset of the destination element group
  assign mask_offset = (uop_eew == RGV_SEW_8) ? {uop_eg[2:0], 2'b00} :
                       (uop_eew == RGV_SEW_16) ? {uop_eg[3:0], 1'b0} : uop_eg;

  // REQUEST
  wire [REQ_W-1:0] request = seq_active_q ? req_q : stg_request_q;
  wire request_write;

  assign {gr_rd_en_o, gr_rd_chk_o, gr_rd_addr_o, request_write, gr_wr_addr_o} = request;
  assign gr_wr_en_o = request_write;
  assign gr_rob_o = seq_active_q ? ins_rob_q : ds_rob_i;
  assign gr_prod_o = seq_active_q ? ins_prod_q : ds_prod_i;

  wire [GEG_W:0] uop_eg_next = {1'b0, uop_eg} + {{GEG_W{1'b0}}, 1'b1};
  wire [END_W-1:0] uop_end = {{(END_W - GEG_W - 1) {1'b0}}, uop_eg_next} << (3'd4 - {1'b0, uop_eew});

  // BODY ELEMENTS
  // Per byte of the destination element group: the element lies in [vstart, vl).
  wire [EG_BYTES-1:0] uop_body;
  wire [VSTART_W-1:0] body_vstart = seq_active_q ? ins_vstart_q : stg_vstart_q;
  wire [VL_W-1:0] body_vl = seq_active_q ? ins_vl_q : stg_vl_q;

  genvar body_byte;
  generate
    for (body_byte = 0; body_byte < EG_BYTES; body_byte = body_byte + 1) begin : g_body
      localparam [3:0] BYTE = body_byte;
      reg [VL_W-1:0] element_index;

      always @(*) begin
        case (uop_eew)
          RGV_SEW_8: element_index = {1'b0, uop_eg, BYTE};
          RGV_SEW_16: element_index = {2'b00, uop_eg, BYTE[3:1]};
          default: element_index = {3'b000, uop_eg, BYTE[3:2]};
        endcase
      end

      assign uop_body[body_byte] = (element_index >= {1'b0, body_vstart}) & (element_index < body_vl);
    end
  endgenerate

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
