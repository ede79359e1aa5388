// Integer and fixed-point ALU: sequencer, read and execute pipeline, mask buffer and write-back.
module rgv_alu #(
    parameter integer UNIT = 0
) (
    clk_i,
    rst_ni,
    ds_valid_i,
    ex_busy_o,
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
    ds_rob_i,
    ds_chk_i,
    ds_prod_i,
    st_valid_i,
    st_op_i,
    st_masked_i,
    st_opnd_i,
    st_wide_vs2_i,
    st_vd_i,
    st_vs1_i,
    st_vs2_i,
    st_scalar_i,
    st_sew_i,
    st_lmul_i,
    st_vl_i,
    st_vstart_i,
    st_vxrm_i,
    st_chk_i,
    gr_req_o,
    gr_first_o,
    gr_rd_en_o,
    gr_rd_addr_o,
    gr_rd_chk_o,
    gr_wr_en_o,
    gr_wr_addr_o,
    gr_rob_o,
    gr_prod_o,
    gr_gnt_i,
    ex_opd_i,
    wb_data_o,
    wb_bmask_o,
    sat_valid_o,
    sat_rob_o,
    cpl_valid_o,
    cpl_rob_o,
    rp_kill_i,
    rp_squash_i,
    rp_wbkill_i,
    flush_i,
    stop_valid_o,
    stop_rob_o,
    stop_vstart_o
);

  `include "rgv_defines.vh"

  localparam integer ELEMS_W = 16;  // most elements in one micro-op
  localparam integer IDX_W = RGV_GEG_W;  // element group index within a register group
  localparam integer BASE_W = 9;  // element index of a micro-op's first element
  localparam integer END_W = RGV_VSTART_W + 1;  // element after a destination group, up to 512

  input wire clk_i;
  input wire rst_ni;

  // dispatch
  input wire ds_valid_i;
  output wire ex_busy_o;
  input wire [RGV_OP_W-1:0] ds_op_i;
  input wire ds_masked_i;
  input wire [RGV_OPND_W-1:0] ds_opnd_i;
  input wire ds_wide_vs2_i;
  input wire [RGV_REG_W-1:0] ds_vd_i;
  input wire [RGV_REG_W-1:0] ds_vs1_i;
  input wire [RGV_REG_W-1:0] ds_vs2_i;
  input wire [RGV_XLEN-1:0] ds_scalar_i;
  input wire [RGV_SEW_W-1:0] ds_sew_i;
  input wire [RGV_LMUL_W-1:0] ds_lmul_i;
  input wire [RGV_VL_W-1:0] ds_vl_i;
  input wire [RGV_VSTART_W-1:0] ds_vstart_i;
  input wire [RGV_VXRM_W-1:0] ds_vxrm_i;
  input wire [RGV_ROB_W-1:0] ds_rob_i;
  input wire [RGV_CHK_W-1:0] ds_chk_i;
  input wire [RGV_NUNIT-1:0] ds_prod_i;

  // staging
  input wire st_valid_i;
  input wire [RGV_OP_W-1:0] st_op_i;
  input wire st_masked_i;
  input wire [RGV_OPND_W-1:0] st_opnd_i;
  input wire st_wide_vs2_i;
  input wire [RGV_REG_W-1:0] st_vd_i;
  input wire [RGV_REG_W-1:0] st_vs1_i;
  input wire [RGV_REG_W-1:0] st_vs2_i;
  input wire [RGV_XLEN-1:0] st_scalar_i;
  input wire [RGV_SEW_W-1:0] st_sew_i;
  input wire [RGV_LMUL_W-1:0] st_lmul_i;
  input wire [RGV_VL_W-1:0] st_vl_i;
  input wire [RGV_VSTART_W-1:0] st_vstart_i;
  input wire [RGV_VXRM_W-1:0] st_vxrm_i;
  input wire [RGV_CHK_W-1:0] st_chk_i;

  // micro-op request and grant
  output wire gr_req_o;
  output wire gr_first_o;
  output wire [RGV_NRD-1:0] gr_rd_en_o;
  output wire [RGV_RD_ADDRS_W-1:0] gr_rd_addr_o;
  output wire [RGV_NRD-1:0] gr_rd_chk_o;
  output wire gr_wr_en_o;
  output wire [RGV_EGA_W-1:0] gr_wr_addr_o;
  output wire [RGV_ROB_W-1:0] gr_rob_o;
  output wire [RGV_NUNIT-1:0] gr_prod_o;
  input wire gr_gnt_i;

  // operands and write-back
  input wire [RGV_OPNDS_W-1:0] ex_opd_i;
  output wire [RGV_EG_W-1:0] wb_data_o;
  output wire [RGV_EG_W-1:0] wb_bmask_o;
  output wire sat_valid_o;
  output wire [RGV_ROB_W-1:0] sat_rob_o;
  output wire cpl_valid_o;
  output wire [RGV_ROB_W-1:0] cpl_rob_o;

  // replay, trap and flush
  input wire rp_kill_i;
  input wire rp_squash_i;
  input wire rp_wbkill_i;
  input wire flush_i;
  output wire stop_valid_o;
  output wire [RGV_ROB_W-1:0] stop_rob_o;
  output wire [RGV_VSTART_W-1:0] stop_vstart_o;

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
    st_lmul_i,
    UNIT[0]
  };

  // For the same reason the group index of a body element fits in five bits.
  wire unused_index_bits;

  // STAGING DECODE
  wire st_widen = (st_op_i == RGV_ALU_WADDU) || (st_op_i == RGV_ALU_WADD) ||
                  (st_op_i == RGV_ALU_WSUBU) || (st_op_i == RGV_ALU_WSUB);
  wire st_narrow = (st_op_i == RGV_ALU_NSRL) || (st_op_i == RGV_ALU_NSRA) ||
                   (st_op_i == RGV_ALU_NCLIPU) || (st_op_i == RGV_ALU_NCLIP);
  wire st_cmp = st_op_i[5];
  wire [2:0] st_lg = 3'd4 - {1'b0, st_sew_i};  // log2 of elements per group at SEW
  wire [2:0] st_lg_dst = st_widen ? st_lg - 3'd1 : st_lg;
  wire [RGV_VL_W-1:0] st_vl_last = st_vl_i - 10'd1;
  wire st_empty = (st_vl_i == 10'd0) || ({1'b0, st_vstart_i} >= st_vl_i);
  wire [RGV_VSTART_W-1:0] st_first_wide = st_vstart_i >> st_lg_dst;
  wire [RGV_VL_W-1:0] st_last_wide = st_vl_last >> st_lg_dst;
  wire [IDX_W-1:0] st_first_idx = st_first_wide[IDX_W-1:0];
  wire [IDX_W-1:0] st_last_idx = st_last_wide[IDX_W-1:0];
  assign unused_index_bits = &{1'b0, st_first_wide[RGV_VSTART_W-1:IDX_W], st_last_wide[RGV_VL_W-1:IDX_W]};

  // FIRST MICRO-OP OF THE STAGED INSTRUCTION
  // A masked instruction always starts with the mask load, and the mask group is that of vstart.
  wire                      st_mload;
  wire                      st_last;
  wire                      st_write;
  wire [       RGV_NRD-1:0] st_rd_en;
  wire [RGV_RD_ADDRS_W-1:0] st_rd_addr;
  wire [       RGV_NRD-1:0] st_rd_chk;
  wire [     RGV_EGA_W-1:0] st_wr_addr;
  wire [        BASE_W-1:0] st_base;
  wire [         END_W-1:0] st_end;
  wire [       ELEMS_W-1:0] unused_st_body;
  wire [               1:0] st_group;

  rgv_alu_uop u_first (
      .widen_i   (st_widen),
      .narrow_i  (st_narrow),
      .cmp_i     (st_cmp),
      .merge_i   (st_op_i == RGV_ALU_MERGE),
      .masked_i  (st_masked_i),
      .vv_i      (st_opnd_i == RGV_OPND_VV),
      .wide_vs2_i(st_wide_vs2_i),
      .vd_i      (st_vd_i),
      .vs1_i     (st_vs1_i),
      .vs2_i     (st_vs2_i),
      .sew_i     (st_sew_i),
      .chk_i     (st_chk_i),
      .vstart_i  (st_vstart_i),
      .vl_i      (st_vl_i),
      .last_idx_i(st_last_idx),
      .idx_i     (st_first_idx),
      .half_i    (1'b0),
      .loaded_i  (1'b0),
      .group_i   (2'd0),
      .mload_o   (st_mload),
      .last_o    (st_last),
      .write_o   (st_write),
      .rd_en_o   (st_rd_en),
      .rd_addr_o (st_rd_addr),
      .rd_chk_o  (st_rd_chk),
      .wr_addr_o (st_wr_addr),
      .base_o    (st_base),
      .end_o     (st_end),
      .body_o    (unused_st_body),
      .group_o   (st_group)
  );

  // STAGED INSTRUCTION
  reg [RGV_OP_W-1:0] stg_op_q;
  reg stg_widen_q;
  reg stg_narrow_q;
  reg stg_cmp_q;
  reg stg_masked_q;
  reg [RGV_OPND_W-1:0] stg_opnd_q;
  reg stg_wide_vs2_q;
  reg [RGV_REG_W-1:0] stg_vd_q;
  reg [RGV_REG_W-1:0] stg_vs1_q;
  reg [RGV_REG_W-1:0] stg_vs2_q;
  reg [RGV_XLEN-1:0] stg_scalar_q;
  reg [RGV_SEW_W-1:0] stg_sew_q;
  reg [RGV_VL_W-1:0] stg_vl_q;
  reg [RGV_VSTART_W-1:0] stg_vstart_q;
  reg [RGV_VXRM_W-1:0] stg_vxrm_q;
  reg [RGV_CHK_W-1:0] stg_chk_q;
  reg stg_empty_q;
  reg [IDX_W-1:0] stg_first_idx_q;
  reg [IDX_W-1:0] stg_last_idx_q;
  reg stg_single_q;
  reg stg_last_q;
  reg stg_write_q;
  reg [RGV_NRD-1:0] stg_rd_en_q;
  reg [RGV_RD_ADDRS_W-1:0] stg_rd_addr_q;
  reg [RGV_NRD-1:0] stg_rd_chk_q;
  reg [RGV_EGA_W-1:0] stg_wr_addr_q;
  reg [BASE_W-1:0] stg_base_q;
  reg [END_W-1:0] stg_end_q;
  reg [1:0] stg_group_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_op_q <= {RGV_OP_W{1'b0}};
      stg_widen_q <= 1'b0;
      stg_narrow_q <= 1'b0;
      stg_cmp_q <= 1'b0;
      stg_masked_q <= 1'b0;
      stg_opnd_q <= RGV_OPND_VV;
      stg_wide_vs2_q <= 1'b0;
      stg_vd_q <= {RGV_REG_W{1'b0}};
      stg_vs1_q <= {RGV_REG_W{1'b0}};
      stg_vs2_q <= {RGV_REG_W{1'b0}};
      stg_scalar_q <= {RGV_XLEN{1'b0}};
      stg_sew_q <= RGV_SEW_8;
      stg_vl_q <= {RGV_VL_W{1'b0}};
      stg_vstart_q <= {RGV_VSTART_W{1'b0}};
      stg_vxrm_q <= RGV_VXRM_RNU;
      stg_chk_q <= {RGV_CHK_W{1'b0}};
      stg_first_idx_q <= {IDX_W{1'b0}};
      stg_last_idx_q <= {IDX_W{1'b0}};
      stg_single_q <= 1'b0;
      stg_last_q <= 1'b0;
      stg_write_q <= 1'b0;
      stg_rd_en_q <= {RGV_NRD{1'b0}};
      stg_rd_addr_q <= {RGV_RD_ADDRS_W{1'b0}};
      stg_rd_chk_q <= {RGV_NRD{1'b0}};
      stg_wr_addr_q <= {RGV_EGA_W{1'b0}};
      stg_base_q <= {BASE_W{1'b0}};
      stg_end_q <= {END_W{1'b0}};
      stg_group_q <= 2'd0;
    end else if (st_valid_i) begin
      stg_op_q <= st_op_i;
      stg_widen_q <= st_widen;
      stg_narrow_q <= st_narrow;
      stg_cmp_q <= st_cmp;
      stg_masked_q <= st_masked_i;
      stg_opnd_q <= st_opnd_i;
      stg_wide_vs2_q <= st_wide_vs2_i;
      stg_vd_q <= st_vd_i;
      stg_vs1_q <= st_vs1_i;
      stg_vs2_q <= st_vs2_i;
      stg_scalar_q <= st_scalar_i;
      stg_sew_q <= st_sew_i;
      stg_vl_q <= st_vl_i;
      stg_vstart_q <= st_vstart_i;
      stg_vxrm_q <= st_vxrm_i;
      stg_chk_q <= st_chk_i;
      stg_first_idx_q <= st_first_idx;
      stg_last_idx_q <= st_last_idx;
      stg_single_q <= st_last && !st_mload;
      stg_last_q <= st_last;
      stg_write_q <= st_write;
      stg_rd_en_q <= st_rd_en;
      stg_rd_addr_q <= st_rd_addr;
      stg_rd_chk_q <= st_rd_chk;
      stg_wr_addr_q <= st_wr_addr;
      stg_base_q <= st_base;
      stg_end_q <= st_end;
      stg_group_q <= st_group;
    end
  end

  // BODY OF THE STAGED FIRST MICRO-OP
  // Only the read stage takes it, so it is formed from the staging registers in the
  // dispatch cycle rather than behind the port's decode.
  wire [2:0] stg_lg = 3'd4 - {1'b0, stg_sew_q};
  wire [2:0] stg_uop_lg = (stg_widen_q || stg_narrow_q) ? stg_lg - 3'd1 : stg_lg;
  wire [BASE_W-1:0] stg_count = {{(BASE_W - 1) {1'b0}}, 1'b1} << stg_uop_lg;
  wire signed [BASE_W+1:0] stg_body_lo = $signed({2'b00, stg_vstart_q}) - $signed({2'b00, stg_base_q});
  wire signed [BASE_W+1:0] stg_body_hi = $signed({1'b0, stg_vl_q}) - $signed({2'b00, stg_base_q});
  reg [ELEMS_W-1:0] stg_body;
  integer j;
  always @* begin
    for (j = 0; j < ELEMS_W; j = j + 1) begin
      stg_body[j] = ($signed(j[BASE_W+1:0]) >= stg_body_lo) && ($signed(j[BASE_W+1:0]) < stg_body_hi) &&
          (j[BASE_W-1:0] < stg_count);
    end
  end

  // SEQUENCER STATE
  reg busy_q;
  reg seq_valid_q;
  reg seq_zero_q;
  reg [5:0] seq_op_q;
  reg seq_widen_q;
  reg seq_narrow_q;
  reg seq_cmp_q;
  reg seq_masked_q;
  reg [1:0] seq_opnd_q;
  reg seq_wide_vs2_q;
  reg [RGV_REG_W-1:0] seq_vd_q;
  reg [RGV_REG_W-1:0] seq_vs1_q;
  reg [RGV_REG_W-1:0] seq_vs2_q;
  reg [RGV_XLEN-1:0] seq_scalar_q;
  reg [1:0] seq_sew_q;
  reg [RGV_VL_W-1:0] seq_vl_q;
  reg [RGV_VSTART_W-1:0] seq_vstart_q;
  reg [1:0] seq_vxrm_q;
  reg [RGV_ROB_W-1:0] seq_rob_q;
  reg [3:0] seq_chk_q;
  reg [RGV_NUNIT-1:0] seq_prod_q;
  reg [IDX_W-1:0] seq_idx_q;
  reg [IDX_W-1:0] seq_last_q;
  reg seq_half_q;
  reg mask_loaded_q;
  reg [1:0] mask_group_q;
  wire wb_last_q;  // last write-back of an instruction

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
      .widen_i   (seq_widen_q),
      .narrow_i  (seq_narrow_q),
      .cmp_i     (seq_cmp_q),
      .merge_i   (seq_op_q == RGV_ALU_MERGE),
      .masked_i  (seq_masked_q),
      .vv_i      (seq_opnd_q == RGV_OPND_VV),
      .wide_vs2_i(seq_wide_vs2_q),
      .vd_i      (seq_vd_q),
      .vs1_i     (seq_vs1_q),
      .vs2_i     (seq_vs2_q),
      .sew_i     (seq_sew_q),
      .chk_i     (seq_chk_q),
      .vstart_i  (seq_vstart_q),
      .vl_i      (seq_vl_q),
      .last_idx_i(seq_last_q),
      .idx_i     (seq_idx_q),
      .half_i    (seq_half_q),
      .loaded_i  (mask_loaded_q),
      .group_i   (mask_group_q),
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

  // FOLLOWING MICRO-OP
  // Computed from registered state ahead of the grant, which only picks it.
  wire [IDX_W-1:0] adv_idx = (!req_mload_q && (!seq_narrow_q || seq_half_q)) ? seq_idx_q + 5'd1 : seq_idx_q;
  wire adv_half = (!req_mload_q && seq_narrow_q) ? !seq_half_q : seq_half_q;
  wire adv_loaded = req_mload_q || mask_loaded_q;
  wire [1:0] adv_group = req_mload_q ? req_group_q : mask_group_q;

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
      .widen_i   (seq_widen_q),
      .narrow_i  (seq_narrow_q),
      .cmp_i     (seq_cmp_q),
      .merge_i   (seq_op_q == RGV_ALU_MERGE),
      .masked_i  (seq_masked_q),
      .vv_i      (seq_opnd_q == RGV_OPND_VV),
      .wide_vs2_i(seq_wide_vs2_q),
      .vd_i      (seq_vd_q),
      .vs1_i     (seq_vs1_q),
      .vs2_i     (seq_vs2_q),
      .sew_i     (seq_sew_q),
      .chk_i     (seq_chk_q),
      .vstart_i  (seq_vstart_q),
      .vl_i      (seq_vl_q),
      .last_idx_i(seq_last_q),
      .idx_i     (adv_idx),
      .half_i    (adv_half),
      .loaded_i  (adv_loaded),
      .group_i   (adv_group),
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

  // SECOND MICRO-OP AFTER A FIRST GRANTED AT DISPATCH
  wire [IDX_W-1:0] second_idx = (!stg_masked_q && !stg_narrow_q) ? stg_first_idx_q + 5'd1 : stg_first_idx_q;
  wire second_half = !stg_masked_q && stg_narrow_q;
  wire second_loaded = stg_masked_q;

  wire [RGV_NRD-1:0] second_rd_en;
  wire [RGV_RD_ADDRS_W-1:0] second_rd_addr;
  wire [RGV_NRD-1:0] second_rd_chk;
  wire second_write;
  wire [RGV_EGA_W-1:0] second_wr_addr;

  wire second_mload;
  wire second_last;
  wire [BASE_W-1:0] unused_second_base;
  wire [END_W-1:0] unused_second_end;
  wire [ELEMS_W-1:0] unused_second_body;
  wire [1:0] second_uop_group;

  rgv_alu_uop u_second (
      .widen_i   (stg_widen_q),
      .narrow_i  (stg_narrow_q),
      .cmp_i     (stg_cmp_q),
      .merge_i   (stg_op_q == RGV_ALU_MERGE),
      .masked_i  (stg_masked_q),
      .vv_i      (stg_opnd_q == RGV_OPND_VV),
      .wide_vs2_i(stg_wide_vs2_q),
      .vd_i      (stg_vd_q),
      .vs1_i     (stg_vs1_q),
      .vs2_i     (stg_vs2_q),
      .sew_i     (stg_sew_q),
      .chk_i     (stg_chk_q),
      .vstart_i  (stg_vstart_q),
      .vl_i      (stg_vl_q),
      .last_idx_i(stg_last_idx_q),
      .idx_i     (second_idx),
      .half_i    (second_half),
      .loaded_i  (second_loaded),
      .group_i   (stg_group_q),
      .mload_o   (second_mload),
      .last_o    (second_last),
      .write_o   (second_write),
      .rd_en_o   (second_rd_en),
      .rd_addr_o (second_rd_addr),
      .rd_chk_o  (second_rd_chk),
      .wr_addr_o (second_wr_addr),
      .base_o    (unused_second_base),
      .end_o     (unused_second_end),
      .body_o    (unused_second_body),
      .group_o   (second_uop_group)
  );

  // STAGED WORK
  // The staged micro-op is dropped once dispatched or flushed, so an idle unit
  // requests nothing until the next instruction is staged.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_empty_q <= 1'b1;
    end else if (flush_i) begin
      stg_empty_q <= 1'b1;
    end else if (st_valid_i) begin
      stg_empty_q <= st_empty;
    end else if (ds_valid_i) begin
      stg_empty_q <= 1'b1;
    end
  end

  // REQUEST
  // An idle unit presents its staged first micro-op from registers. The arbiter
  // grants it only with this unit's dispatch valid, which keeps ds_valid_i off the
  // request.
  wire first_ready = !busy_q && !stg_empty_q;
  wire first_req = first_ready && ds_valid_i;

  assign gr_req_o = seq_valid_q || first_ready;
  assign gr_first_o = !busy_q;
  assign gr_rd_en_o = busy_q ? req_rd_en_q : stg_rd_en_q;
  assign gr_rd_addr_o = busy_q ? req_rd_addr_q : stg_rd_addr_q;
  assign gr_rd_chk_o = busy_q ? req_rd_chk_q : stg_rd_chk_q;
  assign gr_wr_en_o = (seq_valid_q && req_write_q) || (first_ready && stg_write_q);
  assign gr_wr_addr_o = busy_q ? req_wr_addr_q : stg_wr_addr_q;
  assign gr_rob_o = busy_q ? seq_rob_q : ds_rob_i;
  assign gr_prod_o = busy_q ? seq_prod_q : ds_prod_i;
  assign ex_busy_o = busy_q;

  wire             seq_grant = seq_valid_q && gr_gnt_i;
  wire             first_grant = first_req && gr_gnt_i;
  wire             grant = seq_grant || first_grant;

  // PIPELINE STAGES
  // Each micro-op carries the sequencer state from before its grant, so a rewind
  // restores it exactly, mask-buffer bookkeeping included.
  wire             rd_valid_q;
  wire [IDX_W-1:0] rd_seq_idx_q;
  wire             rd_seq_half_q;
  wire             rd_seq_loaded_q;
  wire [      1:0] rd_seq_group_q;

  wire             ex_valid_q;
  wire [IDX_W-1:0] ex_seq_idx_q;
  wire             ex_seq_half_q;
  wire             ex_seq_loaded_q;
  wire [      1:0] ex_seq_group_q;

  // REWIND
  // A killed micro-op in EX takes the younger one in RD with it. Otherwise a squash
  // of RD rewinds to the micro-op there, and one in EX finishes normally.
  wire             rewind_ex = rp_kill_i && ex_valid_q;
  wire             rewind_rd = !rewind_ex && rp_squash_i && rd_valid_q;
  wire             rewind = rewind_ex || rewind_rd;
  wire             drop_rd = rp_squash_i || rewind_ex || flush_i;
  wire             ex_live = ex_valid_q && !rp_kill_i && !flush_i;

  wire [IDX_W-1:0] back_idx = rewind_ex ? ex_seq_idx_q : rd_seq_idx_q;
  wire             back_half = rewind_ex ? ex_seq_half_q : rd_seq_half_q;
  wire             back_loaded = rewind_ex ? ex_seq_loaded_q : rd_seq_loaded_q;
  wire [      1:0] back_group = rewind_ex ? ex_seq_group_q : rd_seq_group_q;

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
      .widen_i   (seq_widen_q),
      .narrow_i  (seq_narrow_q),
      .cmp_i     (seq_cmp_q),
      .merge_i   (seq_op_q == RGV_ALU_MERGE),
      .masked_i  (seq_masked_q),
      .vv_i      (seq_opnd_q == RGV_OPND_VV),
      .wide_vs2_i(seq_wide_vs2_q),
      .vd_i      (seq_vd_q),
      .vs1_i     (seq_vs1_q),
      .vs2_i     (seq_vs2_q),
      .sew_i     (seq_sew_q),
      .chk_i     (seq_chk_q),
      .vstart_i  (seq_vstart_q),
      .vl_i      (seq_vl_q),
      .last_idx_i(seq_last_q),
      .idx_i     (back_idx),
      .half_i    (back_half),
      .loaded_i  (back_loaded),
      .group_i   (back_group),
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

  // SEQUENCER
  // The unit stays busy until the last micro-op has written back, so a rewind always
  // targets the instruction it holds and a suppressed write-back finds it.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      seq_valid_q <= 1'b0;
      seq_zero_q <= 1'b0;
      seq_op_q <= 6'd0;
      seq_widen_q <= 1'b0;
      seq_narrow_q <= 1'b0;
      seq_cmp_q <= 1'b0;
      seq_masked_q <= 1'b0;
      seq_opnd_q <= RGV_OPND_VV;
      seq_wide_vs2_q <= 1'b0;
      seq_vd_q <= {RGV_REG_W{1'b0}};
      seq_vs1_q <= {RGV_REG_W{1'b0}};
      seq_vs2_q <= {RGV_REG_W{1'b0}};
      seq_scalar_q <= {RGV_XLEN{1'b0}};
      seq_sew_q <= RGV_SEW_8;
      seq_vl_q <= {RGV_VL_W{1'b0}};
      seq_vstart_q <= {RGV_VSTART_W{1'b0}};
      seq_vxrm_q <= RGV_VXRM_RNU;
      seq_rob_q <= {RGV_ROB_W{1'b0}};
      seq_chk_q <= 4'd0;
      seq_prod_q <= {RGV_NUNIT{1'b0}};
      seq_idx_q <= {IDX_W{1'b0}};
      seq_last_q <= {IDX_W{1'b0}};
      seq_half_q <= 1'b0;
      mask_loaded_q <= 1'b0;
      mask_group_q <= 2'd0;
      req_rd_en_q <= {RGV_NRD{1'b0}};
      req_rd_addr_q <= {RGV_RD_ADDRS_W{1'b0}};
      req_rd_chk_q <= {RGV_NRD{1'b0}};
      req_write_q <= 1'b0;
      req_mload_q <= 1'b0;
      req_last_q <= 1'b0;
      req_group_q <= 2'd0;
      req_wr_addr_q <= {RGV_EGA_W{1'b0}};
    end else if (flush_i) begin
      busy_q <= 1'b0;
      seq_valid_q <= 1'b0;
      seq_zero_q <= 1'b0;
      mask_loaded_q <= 1'b0;
    end else if (rewind) begin
      seq_valid_q <= 1'b1;
      seq_idx_q <= back_idx;
      seq_half_q <= back_half;
      mask_loaded_q <= back_loaded;
      mask_group_q <= back_group;
      req_rd_en_q <= back_rd_en;
      req_rd_addr_q <= back_rd_addr;
      req_rd_chk_q <= back_rd_chk;
      req_write_q <= back_write;
        req_mload_q <= back_mload;
        req_last_q <= back_last;
        req_group_q <= back_uop_group;
      req_wr_addr_q <= back_wr_addr;
    end else if (ds_valid_i) begin
      busy_q <= 1'b1;
      seq_valid_q <= !stg_empty_q && !(first_grant && stg_single_q);
      seq_zero_q <= stg_empty_q;
      seq_op_q <= stg_op_q;
      seq_widen_q <= stg_widen_q;
      seq_narrow_q <= stg_narrow_q;
      seq_cmp_q <= stg_cmp_q;
      seq_masked_q <= stg_masked_q;
      seq_opnd_q <= stg_opnd_q;
      seq_wide_vs2_q <= stg_wide_vs2_q;
      seq_vd_q <= stg_vd_q;
      seq_vs1_q <= stg_vs1_q;
      seq_vs2_q <= stg_vs2_q;
      seq_scalar_q <= stg_scalar_q;
      seq_sew_q <= stg_sew_q;
      seq_vl_q <= stg_vl_q;
      seq_vstart_q <= stg_vstart_q;
      seq_vxrm_q <= stg_vxrm_q;
      seq_rob_q <= ds_rob_i;
      seq_chk_q <= stg_chk_q;
      seq_prod_q <= ds_prod_i;
      seq_last_q <= stg_last_idx_q;
      mask_group_q <= stg_group_q;

      // the sequencer starts at the second micro-op when the first won its grant
      if (first_grant) begin
        seq_idx_q <= second_idx;
        seq_half_q <= second_half;
        mask_loaded_q <= second_loaded;
        req_rd_en_q <= second_rd_en;
        req_rd_addr_q <= second_rd_addr;
        req_rd_chk_q <= second_rd_chk;
        req_write_q <= second_write;
        req_mload_q <= second_mload;
        req_last_q <= second_last;
        req_group_q <= second_uop_group;
        req_wr_addr_q <= second_wr_addr;
      end else begin
        seq_idx_q <= stg_first_idx_q;
        seq_half_q <= 1'b0;
        mask_loaded_q <= 1'b0;
        req_rd_en_q <= stg_rd_en_q;
        req_rd_addr_q <= stg_rd_addr_q;
        req_rd_chk_q <= stg_rd_chk_q;
        req_write_q <= stg_write_q;
        req_mload_q <= stg_masked_q;
        req_last_q <= stg_last_q;
        req_group_q <= stg_group_q;
        req_wr_addr_q <= stg_wr_addr_q;
      end
    end else begin
      if (seq_zero_q && !wb_last_q) begin
        seq_zero_q <= 1'b0;
        busy_q <= 1'b0;
      end
      if (seq_grant) begin
        if (req_last_q && !req_mload_q) seq_valid_q <= 1'b0;
        seq_idx_q <= adv_idx;
        seq_half_q <= adv_half;
        mask_loaded_q <= adv_loaded;
        mask_group_q <= adv_group;
        req_rd_en_q <= adv_rd_en;
        req_rd_addr_q <= adv_rd_addr;
        req_rd_chk_q <= adv_rd_chk;
        req_write_q <= adv_write;
        req_mload_q <= adv_mload;
        req_last_q <= adv_last;
        req_group_q <= adv_uop_group;
        req_wr_addr_q <= adv_wr_addr;
      end
      if (!seq_valid_q && !seq_zero_q && !rd_valid_q && !ex_valid_q) busy_q <= 1'b0;
    end
  end

  wire                 stop_frozen;
  wire [    END_W-1:0] wb_end_q;
  wire [RGV_ROB_W-1:0] wb_rob_q;
  wire                 wb_write_q;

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
      .rp_wbkill_i(rp_wbkill_i),
      .rst_ni(rst_ni),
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
      .seq_zero_q(seq_zero_q),
      .stop_frozen(stop_frozen),
      .stop_rob_o(stop_rob_o),
      .uop_base(uop_base),
      .uop_body(busy_q ? uop_body : stg_body),
      .uop_end(uop_end),
      .uop_last(uop_last),
      .uop_mload(uop_mload),
      .uop_write(uop_write),
      .cpl_rob_o(cpl_rob_o),
      .cpl_valid_o(cpl_valid_o),
      .ex_seq_group_q(ex_seq_group_q),
      .ex_seq_half_q(ex_seq_half_q),
      .ex_seq_idx_q(ex_seq_idx_q),
      .ex_seq_loaded_q(ex_seq_loaded_q),
      .ex_valid_q(ex_valid_q),
      .rd_seq_group_q(rd_seq_group_q),
      .rd_seq_half_q(rd_seq_half_q),
      .rd_seq_idx_q(rd_seq_idx_q),
      .rd_seq_loaded_q(rd_seq_loaded_q),
      .rd_valid_q(rd_valid_q),
      .sat_rob_o(sat_rob_o),
      .sat_valid_o(sat_valid_o),
      .wb_bmask_o(wb_bmask_o),
      .wb_data_o(wb_data_o),
      .wb_last_q(wb_last_q),
      .wb_end_q(wb_end_q),
      .wb_rob_q(wb_rob_q),
      .wb_write_q(wb_write_q)
  );
  // STOP POINT
  rgv_stop u_stop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .ds_valid_i   (ds_valid_i),
      .ds_work_i    (!stg_empty_q),
      .ds_rob_i     (ds_rob_i),
      .ds_vstart_i  (stg_vstart_q),
      .ds_zero_i    (1'b0),
      .held_rob_i   (seq_rob_q),
      .held_vstart_i(seq_vstart_q),
      .held_zero_i  (1'b0),
      .wb_valid_i   (wb_write_q),
      .wb_rob_i     (wb_rob_q),
      .wb_end_i     (wb_end_q),
      .wbkill_i     (rp_wbkill_i),
      .cpl_valid_i  (cpl_valid_o),
      .cpl_rob_i    (cpl_rob_o),
      .stop_valid_o (stop_valid_o),
      .stop_rob_o   (stop_rob_o),
      .stop_vstart_o(stop_vstart_o),
      .stop_frozen_o(stop_frozen)
  );

endmodule
