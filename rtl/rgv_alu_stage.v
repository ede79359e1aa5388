// ALU staging: decode of the staged instruction and its first and second micro-ops.
`include "rgv_widths.vh"

module rgv_alu_stage #(
    parameter integer ELEMS_W = 16,                // most elements in one micro-op
    parameter integer BASE_W  = 9,                 // element index of a micro-op's first element
    parameter integer END_W   = `RGV_VSTART_W + 1  // element after a destination group, up to 512
) (
    input  wire                       clk_i,
    input  wire                       rst_ni,
    input  wire                       flush_i,
    input  wire                       ds_valid_i,
    // staging
    input  wire                       st_valid_i,
    input  wire [      `RGV_OP_W-1:0] st_op_i,
    input  wire                       st_masked_i,
    input  wire [    `RGV_OPND_W-1:0] st_opnd_i,
    input  wire                       st_wide_vs2_i,
    input  wire [     `RGV_REG_W-1:0] st_vd_i,
    input  wire [     `RGV_REG_W-1:0] st_vs1_i,
    input  wire [     `RGV_REG_W-1:0] st_vs2_i,
    input  wire [      `RGV_XLEN-1:0] st_scalar_i,
    input  wire [     `RGV_SEW_W-1:0] st_sew_i,
    input  wire [      `RGV_VL_W-1:0] st_vl_i,
    input  wire [  `RGV_VSTART_W-1:0] st_vstart_i,
    input  wire [    `RGV_VXRM_W-1:0] st_vxrm_i,
    input  wire [     `RGV_CHK_W-1:0] st_chk_i,
    // staged instruction and first micro-op
    output wire [      `RGV_OP_W-1:0] stg_op_o,
    output wire                       stg_widen_o,
    output wire                       stg_narrow_o,
    output wire                       stg_cmp_o,
    output wire                       stg_masked_o,
    output wire [    `RGV_OPND_W-1:0] stg_opnd_o,
    output wire                       stg_wide_vs2_o,
    output wire [     `RGV_REG_W-1:0] stg_vd_o,
    output wire [     `RGV_REG_W-1:0] stg_vs1_o,
    output wire [     `RGV_REG_W-1:0] stg_vs2_o,
    output wire [      `RGV_XLEN-1:0] stg_scalar_o,
    output wire [     `RGV_SEW_W-1:0] stg_sew_o,
    output wire [      `RGV_VL_W-1:0] stg_vl_o,
    output wire [  `RGV_VSTART_W-1:0] stg_vstart_o,
    output wire [    `RGV_VXRM_W-1:0] stg_vxrm_o,
    output wire [     `RGV_CHK_W-1:0] stg_chk_o,
    output wire                       stg_empty_o,
    output wire [     `RGV_GEG_W-1:0] stg_first_idx_o,
    output wire [     `RGV_GEG_W-1:0] stg_last_idx_o,
    output wire                       stg_single_o,
    output wire                       stg_last_o,
    output wire                       stg_write_o,
    output wire [       `RGV_NRD-1:0] stg_rd_en_o,
    output wire [`RGV_RD_ADDRS_W-1:0] stg_rd_addr_o,
    output wire [       `RGV_NRD-1:0] stg_rd_chk_o,
    output wire [     `RGV_EGA_W-1:0] stg_wr_addr_o,
    output wire [         BASE_W-1:0] stg_base_o,
    output wire [          END_W-1:0] stg_end_o,
    output wire [                1:0] stg_group_o,
    output wire [        ELEMS_W-1:0] stg_body_o,
    // second micro-op
    output wire [     `RGV_GEG_W-1:0] second_idx_o,
    output wire                       second_half_o,
    output wire                       second_loaded_o,
    output wire [       `RGV_NRD-1:0] second_rd_en_o,
    output wire [`RGV_RD_ADDRS_W-1:0] second_rd_addr_o,
    output wire [       `RGV_NRD-1:0] second_rd_chk_o,
    output wire                       second_write_o,
    output wire [     `RGV_EGA_W-1:0] second_wr_addr_o,
    output wire                       second_mload_o,
    output wire                       second_last_o,
    output wire [                1:0] second_uop_group_o
);

  `include "rgv_defines.vh"

  localparam integer IDX_W = RGV_GEG_W;  // element group index within a register group

  // vl never exceeds VLMAX, so the group index of a body element fits in five bits.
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

  // OUTPUTS
  assign stg_op_o = stg_op_q;
  assign stg_widen_o = stg_widen_q;
  assign stg_narrow_o = stg_narrow_q;
  assign stg_cmp_o = stg_cmp_q;
  assign stg_masked_o = stg_masked_q;
  assign stg_opnd_o = stg_opnd_q;
  assign stg_wide_vs2_o = stg_wide_vs2_q;
  assign stg_vd_o = stg_vd_q;
  assign stg_vs1_o = stg_vs1_q;
  assign stg_vs2_o = stg_vs2_q;
  assign stg_scalar_o = stg_scalar_q;
  assign stg_sew_o = stg_sew_q;
  assign stg_vl_o = stg_vl_q;
  assign stg_vstart_o = stg_vstart_q;
  assign stg_vxrm_o = stg_vxrm_q;
  assign stg_chk_o = stg_chk_q;
  assign stg_empty_o = stg_empty_q;
  assign stg_first_idx_o = stg_first_idx_q;
  assign stg_last_idx_o = stg_last_idx_q;
  assign stg_single_o = stg_single_q;
  assign stg_last_o = stg_last_q;
  assign stg_write_o = stg_write_q;
  assign stg_rd_en_o = stg_rd_en_q;
  assign stg_rd_addr_o = stg_rd_addr_q;
  assign stg_rd_chk_o = stg_rd_chk_q;
  assign stg_wr_addr_o = stg_wr_addr_q;
  assign stg_base_o = stg_base_q;
  assign stg_end_o = stg_end_q;
  assign stg_group_o = stg_group_q;
  assign stg_body_o = stg_body;
  assign second_idx_o = second_idx;
  assign second_half_o = second_half;
  assign second_loaded_o = second_loaded;
  assign second_rd_en_o = second_rd_en;
  assign second_rd_addr_o = second_rd_addr;
  assign second_rd_chk_o = second_rd_chk;
  assign second_write_o = second_write;
  assign second_wr_addr_o = second_wr_addr;
  assign second_mload_o = second_mload;
  assign second_last_o = second_last;
  assign second_uop_group_o = second_uop_group;

endmodule
