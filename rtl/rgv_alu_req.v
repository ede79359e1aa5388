// ALU request: fields of the present micro-op and the request registers of the sequencer.
`include "rgv_widths.vh"

module rgv_alu_req #(
    parameter integer ELEMS_W = 16,                // most elements in one micro-op
    parameter integer BASE_W  = 9,                 // element index of a micro-op's first element
    parameter integer END_W   = `RGV_VSTART_W + 1  // element after a destination group, up to 512
) (
    input  wire                       clk_i,
    input  wire                       rst_ni,
    input  wire                       flush_i,
    input  wire                       ds_valid_i,
    input  wire                       rewind_i,
    input  wire                       first_grant_i,
    input  wire                       seq_grant_i,
    input  wire                       young_start_i,
    // instruction held by the sequencer
    input  wire                       seq_widen_i,
    input  wire                       seq_narrow_i,
    input  wire                       seq_cmp_i,
    input  wire [                5:0] seq_op_i,
    input  wire                       seq_masked_i,
    input  wire [                1:0] seq_opnd_i,
    input  wire                       seq_wide_vs2_i,
    input  wire [     `RGV_REG_W-1:0] seq_vd_i,
    input  wire [     `RGV_REG_W-1:0] seq_vs1_i,
    input  wire [     `RGV_REG_W-1:0] seq_vs2_i,
    input  wire [                1:0] seq_sew_i,
    input  wire [                3:0] seq_chk_i,
    input  wire [  `RGV_VSTART_W-1:0] seq_vstart_i,
    input  wire [      `RGV_VL_W-1:0] seq_vl_i,
    input  wire [     `RGV_GEG_W-1:0] seq_last_i,
    // instruction of the micro-op rewound to
    input  wire                       back_widen_i,
    input  wire                       back_narrow_i,
    input  wire                       back_cmp_i,
    input  wire [                5:0] back_op_i,
    input  wire                       back_masked_i,
    input  wire [                1:0] back_opnd_i,
    input  wire                       back_wide_vs2_i,
    input  wire [     `RGV_REG_W-1:0] back_vd_i,
    input  wire [     `RGV_REG_W-1:0] back_vs1_i,
    input  wire [     `RGV_REG_W-1:0] back_vs2_i,
    input  wire [                1:0] back_sew_i,
    input  wire [                3:0] back_chk_i,
    input  wire [  `RGV_VSTART_W-1:0] back_vstart_i,
    input  wire [      `RGV_VL_W-1:0] back_vl_i,
    input  wire [     `RGV_GEG_W-1:0] back_last_i,
    // sequencer state of the present, following and rewound micro-ops
    input  wire [     `RGV_GEG_W-1:0] seq_idx_i,
    input  wire                       seq_half_i,
    input  wire                       mask_loaded_i,
    input  wire [                1:0] mask_group_i,
    input  wire [     `RGV_GEG_W-1:0] adv_idx_i,
    input  wire                       adv_half_i,
    input  wire                       adv_loaded_i,
    input  wire [                1:0] adv_group_i,
    input  wire [     `RGV_GEG_W-1:0] back_idx_i,
    input  wire                       back_half_i,
    input  wire                       back_loaded_i,
    input  wire [                1:0] back_group_i,
    // second and staged first micro-ops
    input  wire [       `RGV_NRD-1:0] second_rd_en_i,
    input  wire [`RGV_RD_ADDRS_W-1:0] second_rd_addr_i,
    input  wire [       `RGV_NRD-1:0] second_rd_chk_i,
    input  wire                       second_write_i,
    input  wire [     `RGV_EGA_W-1:0] second_wr_addr_i,
    input  wire                       second_mload_i,
    input  wire                       second_last_i,
    input  wire [                1:0] second_uop_group_i,
    input  wire [       `RGV_NRD-1:0] stg_rd_en_i,
    input  wire [`RGV_RD_ADDRS_W-1:0] stg_rd_addr_i,
    input  wire [       `RGV_NRD-1:0] stg_rd_chk_i,
    input  wire                       stg_write_i,
    input  wire [     `RGV_EGA_W-1:0] stg_wr_addr_i,
    input  wire                       stg_masked_i,
    input  wire                       stg_last_i,
    input  wire [                1:0] stg_group_i,
    // first micro-op of the younger context
    input  wire [       `RGV_NRD-1:0] young_rd_en_i,
    input  wire [`RGV_RD_ADDRS_W-1:0] young_rd_addr_i,
    input  wire [       `RGV_NRD-1:0] young_rd_chk_i,
    input  wire                       young_write_i,
    input  wire [     `RGV_EGA_W-1:0] young_wr_addr_i,
    input  wire                       young_mload_i,
    input  wire                       young_last_i,
    input  wire [                1:0] young_group_i,
    // request registers and present micro-op
    output wire [       `RGV_NRD-1:0] req_rd_en_o,
    output wire [`RGV_RD_ADDRS_W-1:0] req_rd_addr_o,
    output wire [       `RGV_NRD-1:0] req_rd_chk_o,
    output wire                       req_write_o,
    output wire                       req_mload_o,
    output wire                       req_last_o,
    output wire [                1:0] req_group_o,
    output wire [     `RGV_EGA_W-1:0] req_wr_addr_o,
    output wire                       uop_mload_o,
    output wire                       uop_last_o,
    output wire                       uop_write_o,
    output wire [         BASE_W-1:0] uop_base_o,
    output wire [          END_W-1:0] uop_end_o,
    output wire [        ELEMS_W-1:0] uop_body_o
);

  `include "rgv_defines.vh"

  // request registers of the present micro-op
  reg [RGV_NRD-1:0] req_rd_en_q;
  reg [RGV_RD_ADDRS_W-1:0] req_rd_addr_q;
  reg [RGV_NRD-1:0] req_rd_chk_q;
  reg req_write_q;
  reg req_mload_q;  // the present micro-op loads the mask buffer
  reg req_last_q;
  reg [1:0] req_group_q;  // mask group of the present micro-op
  reg [RGV_EGA_W-1:0] req_wr_addr_q;

  // PRESENT MICRO-OP
  wire uop_mload;
  wire uop_last;
  wire uop_write;
  wire [RGV_NRD-1:0] unused_cur_rd_en;
  wire [RGV_RD_ADDRS_W-1:0] unused_cur_rd_addr;
  wire [RGV_NRD-1:0] unused_cur_rd_chk;
  wire [RGV_EGA_W-1:0] unused_cur_wr_addr;
  wire [BASE_W-1:0] uop_base;
  wire [END_W-1:0] uop_end;
  wire [ELEMS_W-1:0] uop_body;
  wire [1:0] unused_cur_group;

  rgv_alu_uop u_cur (
      .widen_i   (seq_widen_i),
      .narrow_i  (seq_narrow_i),
      .cmp_i     (seq_cmp_i),
      .merge_i   (seq_op_i == RGV_ALU_MERGE),
      .masked_i  (seq_masked_i),
      .vv_i      (seq_opnd_i == RGV_OPND_VV),
      .wide_vs2_i(seq_wide_vs2_i),
      .vd_i      (seq_vd_i),
      .vs1_i     (seq_vs1_i),
      .vs2_i     (seq_vs2_i),
      .sew_i     (seq_sew_i),
      .chk_i     (seq_chk_i),
      .vstart_i  (seq_vstart_i),
      .vl_i      (seq_vl_i),
      .last_idx_i(seq_last_i),
      .idx_i     (seq_idx_i),
      .half_i    (seq_half_i),
      .loaded_i  (mask_loaded_i),
      .group_i   (mask_group_i),
      .mload_o   (uop_mload),
      .last_o    (uop_last),
      .write_o   (uop_write),
      .rd_en_o   (unused_cur_rd_en),
      .rd_addr_o (unused_cur_rd_addr),
      .rd_chk_o  (unused_cur_rd_chk),
      .wr_addr_o (unused_cur_wr_addr),
      .base_o    (uop_base),
      .end_o     (uop_end),
      .body_o    (uop_body),
      .group_o   (unused_cur_group)
  );

  wire [RGV_NRD-1:0] adv_rd_en;
  wire [RGV_RD_ADDRS_W-1:0] adv_rd_addr;
  wire [RGV_NRD-1:0] adv_rd_chk;
  wire adv_write;
  wire [RGV_EGA_W-1:0] adv_wr_addr;

  wire adv_mload;
  wire adv_last;
  wire [BASE_W-1:0] unused_adv_base;
  wire [END_W-1:0] unused_adv_end;
  wire [ELEMS_W-1:0] unused_adv_body;
  wire [1:0] adv_uop_group;

  rgv_alu_uop u_adv (
      .widen_i   (seq_widen_i),
      .narrow_i  (seq_narrow_i),
      .cmp_i     (seq_cmp_i),
      .merge_i   (seq_op_i == RGV_ALU_MERGE),
      .masked_i  (seq_masked_i),
      .vv_i      (seq_opnd_i == RGV_OPND_VV),
      .wide_vs2_i(seq_wide_vs2_i),
      .vd_i      (seq_vd_i),
      .vs1_i     (seq_vs1_i),
      .vs2_i     (seq_vs2_i),
      .sew_i     (seq_sew_i),
      .chk_i     (seq_chk_i),
      .vstart_i  (seq_vstart_i),
      .vl_i      (seq_vl_i),
      .last_idx_i(seq_last_i),
      .idx_i     (adv_idx_i),
      .half_i    (adv_half_i),
      .loaded_i  (adv_loaded_i),
      .group_i   (adv_group_i),
      .mload_o   (adv_mload),
      .last_o    (adv_last),
      .write_o   (adv_write),
      .rd_en_o   (adv_rd_en),
      .rd_addr_o (adv_rd_addr),
      .rd_chk_o  (adv_rd_chk),
      .wr_addr_o (adv_wr_addr),
      .base_o    (unused_adv_base),
      .end_o     (unused_adv_end),
      .body_o    (unused_adv_body),
      .group_o   (adv_uop_group)
  );

  wire [RGV_NRD-1:0] back_rd_en;
  wire [RGV_RD_ADDRS_W-1:0] back_rd_addr;
  wire [RGV_NRD-1:0] back_rd_chk;
  wire back_write;
  wire [RGV_EGA_W-1:0] back_wr_addr;

  wire back_mload;
  wire back_last;
  wire [BASE_W-1:0] unused_back_base;
  wire [END_W-1:0] unused_back_end;
  wire [ELEMS_W-1:0] unused_back_body;
  wire [1:0] back_uop_group;

  rgv_alu_uop u_back (
      .widen_i   (back_widen_i),
      .narrow_i  (back_narrow_i),
      .cmp_i     (back_cmp_i),
      .merge_i   (back_op_i == RGV_ALU_MERGE),
      .masked_i  (back_masked_i),
      .vv_i      (back_opnd_i == RGV_OPND_VV),
      .wide_vs2_i(back_wide_vs2_i),
      .vd_i      (back_vd_i),
      .vs1_i     (back_vs1_i),
      .vs2_i     (back_vs2_i),
      .sew_i     (back_sew_i),
      .chk_i     (back_chk_i),
      .vstart_i  (back_vstart_i),
      .vl_i      (back_vl_i),
      .last_idx_i(back_last_i),
      .idx_i     (back_idx_i),
      .half_i    (back_half_i),
      .loaded_i  (back_loaded_i),
      .group_i   (back_group_i),
      .mload_o   (back_mload),
      .last_o    (back_last),
      .write_o   (back_write),
      .rd_en_o   (back_rd_en),
      .rd_addr_o (back_rd_addr),
      .rd_chk_o  (back_rd_chk),
      .wr_addr_o (back_wr_addr),
      .base_o    (unused_back_base),
      .end_o     (unused_back_end),
      .body_o    (unused_back_body),
      .group_o   (back_uop_group)
  );

  // REQUEST REGISTERS
  // Updated under the sequencer's order of flush, rewind, dispatch and grant, so the
  // request always belongs to the sequencer state beside it.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_rd_en_q <= {RGV_NRD{1'b0}};
      req_rd_addr_q <= {RGV_RD_ADDRS_W{1'b0}};
      req_rd_chk_q <= {RGV_NRD{1'b0}};
      req_write_q <= 1'b0;
      req_mload_q <= 1'b0;
      req_last_q <= 1'b0;
      req_group_q <= 2'd0;
      req_wr_addr_q <= {RGV_EGA_W{1'b0}};
    end else if (!flush_i) begin
      if (rewind_i) begin
        req_rd_en_q <= back_rd_en;
        req_rd_addr_q <= back_rd_addr;
        req_rd_chk_q <= back_rd_chk;
        req_write_q <= back_write;
        req_mload_q <= back_mload;
        req_last_q <= back_last;
        req_group_q <= back_uop_group;
        req_wr_addr_q <= back_wr_addr;
      end else if (ds_valid_i) begin
        // the sequencer starts at the second micro-op when the first won its grant
        if (first_grant_i) begin
          req_rd_en_q <= second_rd_en_i;
          req_rd_addr_q <= second_rd_addr_i;
          req_rd_chk_q <= second_rd_chk_i;
          req_write_q <= second_write_i;
          req_mload_q <= second_mload_i;
          req_last_q <= second_last_i;
          req_group_q <= second_uop_group_i;
          req_wr_addr_q <= second_wr_addr_i;
        end else begin
          req_rd_en_q <= stg_rd_en_i;
          req_rd_addr_q <= stg_rd_addr_i;
          req_rd_chk_q <= stg_rd_chk_i;
          req_write_q <= stg_write_i;
          req_mload_q <= stg_masked_i;
          req_last_q <= stg_last_i;
          req_group_q <= stg_group_i;
          req_wr_addr_q <= stg_wr_addr_i;
        end
      end else if (young_start_i) begin
        req_rd_en_q <= young_rd_en_i;
        req_rd_addr_q <= young_rd_addr_i;
        req_rd_chk_q <= young_rd_chk_i;
        req_write_q <= young_write_i;
        req_mload_q <= young_mload_i;
        req_last_q <= young_last_i;
        req_group_q <= young_group_i;
        req_wr_addr_q <= young_wr_addr_i;
      end else if (seq_grant_i) begin
        req_rd_en_q <= adv_rd_en;
        req_rd_addr_q <= adv_rd_addr;
        req_rd_chk_q <= adv_rd_chk;
        req_write_q <= adv_write;
        req_mload_q <= adv_mload;
        req_last_q <= adv_last;
        req_group_q <= adv_uop_group;
        req_wr_addr_q <= adv_wr_addr;
      end
    end
  end

  // OUTPUTS
  assign req_rd_en_o = req_rd_en_q;
  assign req_rd_addr_o = req_rd_addr_q;
  assign req_rd_chk_o = req_rd_chk_q;
  assign req_write_o = req_write_q;
  assign req_mload_o = req_mload_q;
  assign req_last_o = req_last_q;
  assign req_group_o = req_group_q;
  assign req_wr_addr_o = req_wr_addr_q;
  assign uop_mload_o = uop_mload;
  assign uop_last_o = uop_last;
  assign uop_write_o = uop_write;
  assign uop_base_o = uop_base;
  assign uop_end_o = uop_end;
  assign uop_body_o = uop_body;

endmodule
