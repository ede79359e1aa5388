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
    gr_req_o,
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
  localparam integer POS_W = 7;  // element index within one mask element group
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

  // micro-op request and grant
  output wire gr_req_o;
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

  // Unused inputs: vl never exceeds VLMAX, so the group size is not needed, and
  // the ALU never reads its destination, so the vd check bit is not either.
  wire unused_inputs = &{1'b0, ds_lmul_i, ds_chk_i[RGV_CHK_VD], UNIT[0]};

  // For the same reason the group index of a body element fits in five bits.
  wire unused_index_bits;

  // DISPATCH DECODE
  wire ds_widen = (ds_op_i == RGV_ALU_WADDU) || (ds_op_i == RGV_ALU_WADD) ||
                  (ds_op_i == RGV_ALU_WSUBU) || (ds_op_i == RGV_ALU_WSUB);
  wire ds_narrow = (ds_op_i == RGV_ALU_NSRL) || (ds_op_i == RGV_ALU_NSRA) ||
                   (ds_op_i == RGV_ALU_NCLIPU) || (ds_op_i == RGV_ALU_NCLIP);
  wire ds_cmp = ds_op_i[5];
  wire [2:0] ds_lg = 3'd4 - {1'b0, ds_sew_i};  // log2 of elements per group at SEW
  wire [2:0] ds_lg_dst = ds_widen ? ds_lg - 3'd1 : ds_lg;
  wire [RGV_VL_W-1:0] ds_vl_last = ds_vl_i - 10'd1;
  wire ds_empty = (ds_vl_i == 10'd0) || ({1'b0, ds_vstart_i} >= ds_vl_i);
  wire [RGV_VSTART_W-1:0] ds_first_wide = ds_vstart_i >> ds_lg_dst;
  wire [RGV_VL_W-1:0] ds_last_wide = ds_vl_last >> ds_lg_dst;
  wire [IDX_W-1:0] ds_first_idx = ds_first_wide[IDX_W-1:0];
  wire [IDX_W-1:0] ds_last_idx = ds_last_wide[IDX_W-1:0];
  assign unused_index_bits = &{1'b0, ds_first_wide[RGV_VSTART_W-1:IDX_W], ds_last_wide[RGV_VL_W-1:IDX_W]};

  // FIRST MICRO-OP
  // An idle unit requests it from the dispatch bus in the dispatch cycle. The path is
  // kept apart from the sequencer's to stay short: a masked instruction always starts
  // with the mask load, and the mask group is that of vstart.
  wire [2:0] first_lg = ds_narrow ? ds_lg - 3'd1 : ds_lg_dst;
  wire [BASE_W-1:0] first_base = {{(BASE_W - IDX_W) {1'b0}}, ds_first_idx} << ds_lg_dst;
  wire [BASE_W-1:0] first_count = {{(BASE_W - 1) {1'b0}}, 1'b1} << first_lg;
  wire [1:0] first_mask_group = first_base[BASE_W-1:POS_W];
  wire first_last = !ds_narrow && (ds_first_idx == ds_last_idx);
  wire first_single = !ds_masked_i && first_last;
  wire first_mask_full = ((first_base[POS_W-1:0] | (first_count[POS_W-1:0] - 7'd1)) == 7'h7f);
  wire first_write = !ds_masked_i && !ds_narrow && (!ds_cmp || first_mask_full || first_last);
  wire first_read_vs2 = ds_masked_i || (ds_op_i != RGV_ALU_MERGE);
  wire first_read_vs1 = !ds_masked_i && (ds_opnd_i == RGV_OPND_VV);

  reg [IDX_W-1:0] first_vs2_index;
  always @* begin
    if (ds_narrow) first_vs2_index = {ds_first_idx[IDX_W-2:0], 1'b0};
    else if (ds_widen && !ds_wide_vs2_i) first_vs2_index = ds_first_idx >> 1;
    else first_vs2_index = ds_first_idx;
  end
  wire [IDX_W-1:0] first_vs1_index = ds_widen ? ds_first_idx >> 1 : ds_first_idx;

  wire [RGV_EGA_W-1:0] first_vs2_addr = {ds_vs2_i, 2'b00} + {2'b00, first_vs2_index};
  wire [RGV_EGA_W-1:0] first_vs1_addr = {ds_vs1_i, 2'b00} + {2'b00, first_vs1_index};
  wire [RGV_EGA_W-1:0] first_mask_addr = {5'd0, first_mask_group};
  wire [RGV_EGA_W-1:0] first_vd_addr = ds_cmp ? {ds_vd_i, first_mask_group}
                                                  : {ds_vd_i, 2'b00} + {2'b00, ds_first_idx};

  wire [END_W-1:0] first_end = ds_cmp ? {{1'b0, first_mask_group} + 3'd1, 7'd0}
                                     : ({{(END_W - IDX_W) {1'b0}}, ds_first_idx} + 10'd1) << ds_lg_dst;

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

  // NEXT MICRO-OP
  wire [2:0] seq_lg = 3'd4 - {1'b0, seq_sew_q};
  wire [2:0] seq_lg_dst = seq_widen_q ? seq_lg - 3'd1 : seq_lg;
  wire [2:0] uop_lg = seq_narrow_q ? seq_lg - 3'd1 : seq_lg_dst;
  wire [BASE_W-1:0] idx_wide = {{(BASE_W - IDX_W) {1'b0}}, seq_idx_q};
  wire [BASE_W-1:0] half_wide = {{(BASE_W - 1) {1'b0}}, seq_half_q};
  wire [     BASE_W-1:0] uop_base = seq_narrow_q ? (idx_wide << seq_lg) | (half_wide << uop_lg)
                                                 : idx_wide << seq_lg_dst;
  wire [BASE_W-1:0] uop_count = {{(BASE_W - 1) {1'b0}}, 1'b1} << uop_lg;
  wire [1:0] uop_mask_group = uop_base[BASE_W-1:POS_W];
  wire uop_mload = seq_masked_q && (!mask_loaded_q || (mask_group_q != uop_mask_group));
  wire uop_last = (seq_idx_q == seq_last_q) && (!seq_narrow_q || seq_half_q);
  wire uop_mask_full = ((uop_base[POS_W-1:0] | (uop_count[POS_W-1:0] - 7'd1)) == 7'h7f);
  wire uop_write = !uop_mload && (seq_narrow_q ? seq_half_q :
                                  seq_cmp_q ? (uop_mask_full || uop_last) : 1'b1);
  wire uop_read_vs2 = uop_mload || seq_masked_q || (seq_op_q != RGV_ALU_MERGE);
  wire uop_read_vs1 = !uop_mload && (seq_opnd_q == RGV_OPND_VV);

  reg [IDX_W-1:0] vs2_index;
  always @* begin
    if (seq_narrow_q) vs2_index = {seq_idx_q[IDX_W-2:0], seq_half_q};
    else if (seq_widen_q && !seq_wide_vs2_q) vs2_index = seq_idx_q >> 1;
    else vs2_index = seq_idx_q;
  end
  wire [IDX_W-1:0] vs1_index = seq_widen_q ? seq_idx_q >> 1 : seq_idx_q;

  wire [RGV_EGA_W-1:0] vs2_addr = {seq_vs2_q, 2'b00} + {2'b00, vs2_index};
  wire [RGV_EGA_W-1:0] vs1_addr = {seq_vs1_q, 2'b00} + {2'b00, vs1_index};
  wire [RGV_EGA_W-1:0] mask_addr = {5'd0, uop_mask_group};
  wire [  RGV_EGA_W-1:0] vd_addr = seq_cmp_q ? {seq_vd_q, uop_mask_group}
                                             : {seq_vd_q, 2'b00} + {2'b00, seq_idx_q};
  wire [END_W-1:0] uop_end = seq_cmp_q ? {{1'b0, uop_mask_group} + 3'd1, 7'd0}
                                       : ({{(END_W - IDX_W) {1'b0}}, seq_idx_q} + 10'd1) << seq_lg_dst;

  // body elements of the granted micro-op, before masking
  wire [RGV_VSTART_W-1:0] body_vstart = busy_q ? seq_vstart_q : ds_vstart_i;
  wire [RGV_VL_W-1:0] body_vl = busy_q ? seq_vl_q : ds_vl_i;
  wire [BASE_W-1:0] body_base = busy_q ? uop_base : first_base;
  wire [BASE_W-1:0] body_count = busy_q ? uop_count : first_count;
  wire signed [BASE_W+1:0] body_lo = $signed({2'b00, body_vstart}) - $signed({2'b00, body_base});
  wire signed [BASE_W+1:0] body_hi = $signed({1'b0, body_vl}) - $signed({2'b00, body_base});
  reg [ELEMS_W-1:0] uop_body;
  integer j;
  always @* begin
    for (j = 0; j < ELEMS_W; j = j + 1) begin
      uop_body[j] = ($signed(j[BASE_W+1:0]) >= body_lo) && ($signed(j[BASE_W+1:0]) < body_hi) &&
          (j[BASE_W-1:0] < body_count);
    end
  end

  // REQUEST
  // ds_valid_i comes late in the cycle, so it only gates the request and write enable.
  // The other fields follow busy_q and are don't-care while no request is raised.
  wire first_ready = !busy_q && !ds_empty;
  wire first_req = first_ready && ds_valid_i;

  wire [2:0] seq_rd_en = {1'b0, uop_read_vs1, uop_read_vs2};
  wire [3*RGV_EGA_W-1:0] seq_rd_addr = {
    {RGV_EGA_W{1'b0}},
    uop_read_vs1 ? vs1_addr : {RGV_EGA_W{1'b0}},
    uop_mload ? mask_addr : (uop_read_vs2 ? vs2_addr : {RGV_EGA_W{1'b0}})
  };
  wire [2:0] seq_rd_chk = {
    1'b0,
    uop_read_vs1 & seq_chk_q[RGV_CHK_VS1],
    uop_mload ? seq_chk_q[RGV_CHK_V0] : (uop_read_vs2 & seq_chk_q[RGV_CHK_VS2])
  };

  wire [2:0] first_rd_en = {1'b0, first_read_vs1, first_read_vs2};
  wire [3*RGV_EGA_W-1:0] first_rd_addr = {
    {RGV_EGA_W{1'b0}},
    first_read_vs1 ? first_vs1_addr : {RGV_EGA_W{1'b0}},
    ds_masked_i ? first_mask_addr : (first_read_vs2 ? first_vs2_addr : {RGV_EGA_W{1'b0}})
  };
  wire [2:0] first_rd_chk = {
    1'b0,
    first_read_vs1 & ds_chk_i[RGV_CHK_VS1],
    ds_masked_i ? ds_chk_i[RGV_CHK_V0] : (first_read_vs2 & ds_chk_i[RGV_CHK_VS2])
  };

  assign gr_req_o = seq_valid_q || first_req;
  assign gr_rd_en_o = busy_q ? seq_rd_en : first_rd_en;
  assign gr_rd_addr_o = busy_q ? seq_rd_addr : first_rd_addr;
  assign gr_rd_chk_o = busy_q ? seq_rd_chk : first_rd_chk;
  assign gr_wr_en_o = (seq_valid_q && uop_write) || (first_ready && first_write && ds_valid_i);
  assign gr_wr_addr_o = busy_q ? (uop_write ? vd_addr : {RGV_EGA_W{1'b0}})
                               : (first_write ? first_vd_addr : {RGV_EGA_W{1'b0}});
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

  // SEQUENCER
  // The unit stays busy until the last micro-op has left EX, so a rewind always
  // targets the instruction it holds.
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
    end else if (ds_valid_i) begin
      busy_q <= 1'b1;
      seq_valid_q <= !ds_empty && !(first_grant && first_single);
      seq_zero_q <= ds_empty;
      seq_op_q <= ds_op_i;
      seq_widen_q <= ds_widen;
      seq_narrow_q <= ds_narrow;
      seq_cmp_q <= ds_cmp;
      seq_masked_q <= ds_masked_i;
      seq_opnd_q <= ds_opnd_i;
      seq_wide_vs2_q <= ds_wide_vs2_i;
      seq_vd_q <= ds_vd_i;
      seq_vs1_q <= ds_vs1_i;
      seq_vs2_q <= ds_vs2_i;
      seq_scalar_q <= ds_scalar_i;
      seq_sew_q <= ds_sew_i;
      seq_vl_q <= ds_vl_i;
      seq_vstart_q <= ds_vstart_i;
      seq_vxrm_q <= ds_vxrm_i;
      seq_rob_q <= ds_rob_i;
      seq_chk_q <= ds_chk_i;
      seq_prod_q <= ds_prod_i;
      seq_last_q <= ds_last_idx;
      mask_group_q <= first_mask_group;

      // the sequencer starts at the second micro-op when the first won its grant
      if (first_grant && !ds_masked_i && !ds_narrow) seq_idx_q <= ds_first_idx + 5'd1;
      else seq_idx_q <= ds_first_idx;
      seq_half_q <= first_grant && !ds_masked_i && ds_narrow;
      mask_loaded_q <= first_grant && ds_masked_i;
    end else begin
      if (seq_zero_q && !wb_last_q) begin
        seq_zero_q <= 1'b0;
        busy_q <= 1'b0;
      end
      if (seq_grant && uop_mload) begin
        mask_loaded_q <= 1'b1;
        mask_group_q  <= uop_mask_group;
      end else if (seq_grant) begin
        if (uop_last) seq_valid_q <= 1'b0;
        if (seq_narrow_q) seq_half_q <= !seq_half_q;
        if (!seq_narrow_q || seq_half_q) seq_idx_q <= seq_idx_q + 5'd1;
      end
      if (!seq_valid_q && !seq_zero_q && !rd_valid_q) busy_q <= 1'b0;
    end
  end

  wire                 stop_frozen;
  wire [    END_W-1:0] wb_end_q;
  wire [RGV_ROB_W-1:0] wb_rob_q;
  wire                 wb_write_q;

  rgv_alu_pipe u_pipe (
      .clk_i(clk_i),
      .drop_rd(drop_rd),
      .ds_first_idx(ds_first_idx),
      .ds_masked_i(ds_masked_i),
      .ds_op_i(ds_op_i),
      .ds_opnd_i(ds_opnd_i),
      .ds_rob_i(ds_rob_i),
      .ds_scalar_i(ds_scalar_i),
      .ds_sew_i(ds_sew_i),
      .ds_vxrm_i(ds_vxrm_i),
      .ds_wide_vs2_i(ds_wide_vs2_i),
      .ds_widen(ds_widen),
      .ex_live(ex_live),
      .ex_opd_i(ex_opd_i),
      .first_base(first_base),
      .first_end(first_end),
      .first_grant(first_grant),
      .first_mask_group(first_mask_group),
      .first_single(first_single),
      .first_write(first_write),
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
      .uop_body(uop_body),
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
      .ds_work_i    (!ds_empty),
      .ds_rob_i     (ds_rob_i),
      .ds_vstart_i  (ds_vstart_i),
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
