// Multiply unit sequencer: the two contexts, the element group of the sequenced instruction and the request of its next micro-op.
`include "rgv_widths.vh"

module rgv_mul_seq #(
    parameter integer REQ_W = 3 + 3 + 3 * `RGV_EGA_W + 1 + `RGV_EGA_W,  // request fields of one micro-op
    parameter integer END_W = `RGV_VSTART_W + 1,  // element after a destination group, up to 512
    parameter integer MOFF_W = 5  // mask window offset, in 4-bit steps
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
    input  wire                             ex1_ctx_q,
    input  wire [           `RGV_GEG_W-1:0] ex1_eg_q,
    input  wire                             ex1_mload_q,
    input  wire                             ex1_valid_q,
    input  wire                             ex1_wr_q,
    input  wire [  `RGV_NAL*`RGV_ROB_W-1:0] ex_pub_done_rob_i,
    input  wire [             `RGV_NAL-1:0] ex_pub_done_valid_i,
    input  wire [  `RGV_NAL*`RGV_POS_W-1:0] ex_pub_pos_i,
    input  wire [  `RGV_NAL*`RGV_ROB_W-1:0] ex_pub_rob_i,
    input  wire [             `RGV_NAL-1:0] ex_pub_valid_i,
    input  wire                             flush_i,
    input  wire                             gr_gnt_i,
    input  wire                             rd_ctx_q,
    input  wire [           `RGV_GEG_W-1:0] rd_eg_q,
    input  wire                             rd_mload_q,
    input  wire                             rd_valid_q,
    input  wire                             rd_wr_q,
    input  wire                             rp_kill_i,
    input  wire                             rp_squash_i,
    input  wire                             rp_wbkill_i,
    input  wire                             rst_ni,
    input  wire [           `RGV_GEG_W-1:0] second_eg,
    input  wire [                REQ_W-1:0] second_request,
    input  wire                             stg_a_signed_q,
    input  wire                             stg_acc_q,
    input  wire                             stg_b_signed_q,
    input  wire [                      3:0] stg_chk_q,
    input  wire [                      1:0] stg_eew_q,
    input  wire [           `RGV_GEG_W-1:0] stg_first_eg_q,
    input  wire                             stg_high_q,
    input  wire [           `RGV_GEG_W-1:0] stg_last_eg_q,
    input  wire                             stg_masked_q,
    input  wire [                REQ_W-1:0] stg_request_q,
    input  wire [            `RGV_XLEN-1:0] stg_scalar_rep_q,
    input  wire [                      1:0] stg_sew_q,
    input  wire                             stg_smul_q,
    input  wire                             stg_sub_q,
    input  wire [           `RGV_REG_W-1:0] stg_vd_q,
    input  wire [            `RGV_VL_W-1:0] stg_vl_q,
    input  wire [           `RGV_REG_W-1:0] stg_vs1_q,
    input  wire [           `RGV_REG_W-1:0] stg_vs2_q,
    input  wire [        `RGV_VSTART_W-1:0] stg_vstart_q,
    input  wire                             stg_vx_q,
    input  wire [                      1:0] stg_vxrm_q,
    input  wire                             stg_wide_q,
    input  wire                             stg_work_q,
    input  wire                             wb_ctx_q,
    input  wire [                END_W-1:0] wb_end_q,
    input  wire                             wb_last_q,
    input  wire [           `RGV_ROB_W-1:0] wb_rob_q,
    input  wire                             wb_wr_q,
    output wire [           `RGV_ROB_W-1:0] cpl_rob_o,
    output wire                             cpl_valid_o,
    output wire                             ex1_live,
    output wire                             ex_busy_o,
    output wire                             ex_idle_o,
    output wire [           `RGV_ROB_W-1:0] ex_pub_done_rob_o,
    output wire                             ex_pub_done_valid_o,
    output wire [           `RGV_POS_W-1:0] ex_pub_pos_o,
    output wire [           `RGV_ROB_W-1:0] ex_pub_rob_o,
    output wire                             ex_pub_valid_o,
    output wire                             first_gnt,
    output wire                             first_single,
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
    output wire                             ins_a_signed_q,
    output wire                             ins_acc_q,
    output wire                             ins_b_signed_q,
    output wire                             ins_high_q,
    output wire                             ins_masked_q,
    output wire [           `RGV_ROB_W-1:0] ins_rob_q,
    output wire [            `RGV_XLEN-1:0] ins_scalar_q,
    output wire [                      1:0] ins_sew_q,
    output wire                             ins_smul_q,
    output wire                             ins_sub_q,
    output wire                             ins_vx_q,
    output wire [                      1:0] ins_vxrm_q,
    output wire                             ins_wide_q,
    output wire [               MOFF_W-1:0] mask_offset,
    output wire                             rd_drop,
    output wire                             rewind,
    output wire                             seq_active_q,
    output wire                             seq_ctx_q,
    output wire                             seq_gnt,
    output wire                             seq_last_uop,
    output wire [           `RGV_ROB_W-1:0] stop_rob_o,
    output wire                             stop_valid_o,
    output wire [        `RGV_VSTART_W-1:0] stop_vstart_o,
    output wire                             take_ctx,
    output wire [        `RGV_EG_BYTES-1:0] uop_body,
    output wire [                      1:0] uop_eew,
    output wire [           `RGV_GEG_W-1:0] uop_eg,
    output wire [                END_W-1:0] uop_end,
    output wire                             uop_mload
);

  `include "rgv_defines.vh"

  localparam integer EGA_W = RGV_EGA_W;
  localparam integer ROB_W = RGV_ROB_W;
  localparam integer NU = RGV_NUNIT;
  localparam integer XLEN = RGV_XLEN;
  localparam integer VSTART_W = RGV_VSTART_W;
  localparam integer GEG_W = RGV_GEG_W;  // element group within an LMUL 8 group
  localparam integer VL_W = RGV_VL_W;
  localparam integer REG_W = RGV_REG_W;
  localparam integer EG_BYTES = RGV_EG_BYTES;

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

  wire [CTX_W-1:0] seq_fields;
  wire [CTX_W-1:0] young_fields;
  wire last_gnt;
  wire young_start;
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
  wire [1:0] ins_eew_q;
  wire [VL_W-1:0] ins_vl_q;
  wire [VSTART_W-1:0] ins_vstart_q;
  wire [3:0] ins_chk_q;
  wire [NU-1:0] ins_prod_q;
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
  assign seq_last_uop = ~seq_mload_q & (seq_eg_q == seq_last_eg_q);
  assign first_single = ~stg_masked_q & (stg_first_eg_q == stg_last_eg_q);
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
  // A killed micro-op in EX1 takes the younger one in RD with it.
  wire rd_uop = rd_valid_q & (rd_wr_q | rd_mload_q);
  wire ex1_uop = ex1_wr_q | ex1_mload_q;
  assign rd_drop  = flush_i | (rd_uop & (rp_squash_i | rewind_ex));
  assign ex1_live = ex1_valid_q & ~(rp_kill_i & ex1_uop) & ~flush_i;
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
  assign uop_eg = seq_active_q ? seq_eg_q : stg_first_eg_q;
  assign uop_eew = seq_active_q ? ins_eew_q : stg_eew_q;
  assign uop_mload = seq_active_q ? seq_mload_q : stg_masked_q;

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
  assign uop_end = {{(END_W - GEG_W - 1) {1'b0}}, uop_eg_next} << (3'd4 - {1'b0, uop_eew});

  // BODY ELEMENTS
  // Per byte of the destination element group: the element lies in [vstart, vl).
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

endmodule
