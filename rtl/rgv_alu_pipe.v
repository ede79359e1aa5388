// ALU pipeline: read, execute and write-back stages, the mask buffer, compare and narrowing collection, and completion.
`include "rgv_widths.vh"

module rgv_alu_pipe #(
    parameter integer ELEMS_W = 16,                // most elements in one micro-op
    parameter integer BASE_W  = 9,                 // element index of a micro-op's first element
    parameter integer END_W   = `RGV_VSTART_W + 1  // element after a destination group, up to 512
) (
    input  wire                    clk_i,
    input  wire                    drop_rd,
    input  wire [  `RGV_GEG_W-1:0] ds_first_idx,
    input  wire                    ds_masked_i,
    input  wire [   `RGV_OP_W-1:0] ds_op_i,
    input  wire [ `RGV_OPND_W-1:0] ds_opnd_i,
    input  wire [  `RGV_ROB_W-1:0] ds_rob_i,
    input  wire [   `RGV_XLEN-1:0] ds_scalar_i,
    input  wire [  `RGV_SEW_W-1:0] ds_sew_i,
    input  wire [ `RGV_VXRM_W-1:0] ds_vxrm_i,
    input  wire                    ds_wide_vs2_i,
    input  wire                    ds_widen,
    input  wire                    ex_live,
    input  wire [`RGV_OPNDS_W-1:0] ex_opd_i,
    // the sequencer uses the other bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      BASE_W-1:0] first_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    first_ctx,
    input  wire [       END_W-1:0] first_end,
    input  wire                    first_grant,
    input  wire [             1:0] first_mask_group,
    input  wire                    first_single,
    input  wire                    first_write,
    input  wire                    flush_i,
    input  wire                    grant,
    input  wire [             1:0] mask_group_q,
    input  wire                    mask_loaded_q,
    input  wire                    rewind,
    input  wire                    rst_ni,
    input  wire                    seq_ctx_q,
    input  wire                    seq_grant,
    input  wire                    seq_half_q,
    input  wire [  `RGV_GEG_W-1:0] seq_idx_q,
    input  wire                    seq_masked_q,
    input  wire [             5:0] seq_op_q,
    input  wire [             1:0] seq_opnd_q,
    input  wire [  `RGV_ROB_W-1:0] seq_rob_q,
    input  wire [   `RGV_XLEN-1:0] seq_scalar_q,
    input  wire [             1:0] seq_sew_q,
    input  wire [             1:0] seq_vxrm_q,
    input  wire                    seq_wide_vs2_q,
    input  wire                    seq_widen_q,
    // the sequencer uses the other bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      BASE_W-1:0] uop_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     ELEMS_W-1:0] uop_body,
    input  wire [       END_W-1:0] uop_end,
    input  wire                    uop_last,
    input  wire                    uop_mload,
    input  wire                    uop_write,
    output reg                     ex_ctx_q,
    output reg  [             1:0] ex_seq_group_q,
    output reg                     ex_seq_half_q,
    output reg  [  `RGV_GEG_W-1:0] ex_seq_idx_q,
    output reg                     ex_seq_loaded_q,
    output reg                     ex_valid_q,
    output reg                     rd_ctx_q,
    output reg  [             1:0] rd_seq_group_q,
    output reg                     rd_seq_half_q,
    output reg  [  `RGV_GEG_W-1:0] rd_seq_idx_q,
    output reg                     rd_seq_loaded_q,
    output reg                     rd_valid_q,
    output wire [  `RGV_ROB_W-1:0] sat_rob_o,
    output wire                    sat_valid_o,
    output wire [   `RGV_EG_W-1:0] wb_bmask_o,
    output wire [   `RGV_EG_W-1:0] wb_data_o,
    output reg                     wb_ctx_q,
    output reg                     wb_last_q,
    output reg  [       END_W-1:0] wb_end_q,
    output reg  [  `RGV_ROB_W-1:0] wb_rob_q,
    output reg                     wb_write_q
);

  `include "rgv_defines.vh"

  localparam integer IDX_W = RGV_GEG_W;  // element group index within a register group
  localparam integer POS_W = 7;  // element index within one mask element group
  localparam integer QUAD_W = 5;  // the same in units of four elements
  localparam integer HALF_W = 64;

  reg [  ELEMS_W-1:0] ex_body_q;
  reg                 ex_cmp_q;
  reg [    END_W-1:0] ex_end_q;
  reg                 ex_half_q;
  reg                 ex_last_q;
  reg                 ex_mask_elems_q;
  reg                 ex_masked_q;
  reg                 ex_mload_q;
  reg                 ex_narrow_q;
  reg [   QUAD_W-1:0] ex_pos_q;
  reg [RGV_ROB_W-1:0] ex_rob_q;
  reg [          1:0] ex_sew_q;
  reg                 ex_widen_q;
  reg                 ex_write_q;
  reg [  ELEMS_W-1:0] rd_body_q;
  reg [    END_W-1:0] rd_end_q;
  reg                 rd_half_q;
  reg                 rd_last_q;
  reg                 rd_masked_q;
  reg                 rd_mload_q;
  reg [          5:0] rd_op_q;
  reg [   QUAD_W-1:0] rd_pos_q;
  reg [RGV_ROB_W-1:0] rd_rob_q;
  reg [ RGV_XLEN-1:0] rd_scalar_q;
  reg [          1:0] rd_sew_q;
  reg                 rd_vv_q;
  reg [          1:0] rd_vxrm_q;
  reg                 rd_wide_vs2_q;
  reg                 rd_write_q;

  // READ STAGE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_ctx_q <= 1'b0;
      rd_mload_q <= 1'b0;
      rd_write_q <= 1'b0;
      rd_last_q <= 1'b0;
      rd_rob_q <= {RGV_ROB_W{1'b0}};
      rd_op_q <= 6'd0;
      rd_sew_q <= RGV_SEW_8;
      rd_vv_q <= 1'b0;
      rd_wide_vs2_q <= 1'b0;
      rd_half_q <= 1'b0;
      rd_vxrm_q <= RGV_VXRM_RNU;
      rd_masked_q <= 1'b0;
      rd_scalar_q <= {RGV_XLEN{1'b0}};
      rd_pos_q <= {QUAD_W{1'b0}};
      rd_body_q <= {ELEMS_W{1'b0}};
      rd_end_q <= {END_W{1'b0}};
      rd_seq_idx_q <= {IDX_W{1'b0}};
      rd_seq_half_q <= 1'b0;
      rd_seq_loaded_q <= 1'b0;
      rd_seq_group_q <= 2'd0;
    end else begin
      rd_valid_q <= grant && !rewind && !flush_i;
      if (seq_grant) begin
        rd_ctx_q <= seq_ctx_q;
        rd_mload_q <= uop_mload;
        rd_write_q <= uop_write;
        rd_last_q <= !uop_mload && uop_last;
        rd_rob_q <= seq_rob_q;
        rd_op_q <= seq_op_q;
        rd_sew_q <= seq_sew_q;
        rd_vv_q <= (seq_opnd_q == RGV_OPND_VV);
        rd_wide_vs2_q <= seq_wide_vs2_q;
        rd_half_q <= seq_widen_q ? seq_idx_q[0] : seq_half_q;
        rd_vxrm_q <= seq_vxrm_q;
        rd_masked_q <= seq_masked_q;
        rd_scalar_q <= seq_scalar_q;
        rd_pos_q <= uop_base[POS_W-1:POS_W-QUAD_W];
        rd_body_q <= uop_body;
        rd_end_q <= uop_end;
        rd_seq_idx_q <= seq_idx_q;
        rd_seq_half_q <= seq_half_q;
        rd_seq_loaded_q <= mask_loaded_q;
        rd_seq_group_q <= mask_group_q;
      end else if (first_grant) begin
        rd_ctx_q <= first_ctx;
        rd_mload_q <= ds_masked_i;
        rd_write_q <= first_write;
        rd_last_q <= first_single;
        rd_rob_q <= ds_rob_i;
        rd_op_q <= ds_op_i;
        rd_sew_q <= ds_sew_i;
        rd_vv_q <= (ds_opnd_i == RGV_OPND_VV);
        rd_wide_vs2_q <= ds_wide_vs2_i;
        rd_half_q <= ds_widen && ds_first_idx[0];
        rd_vxrm_q <= ds_vxrm_i;
        rd_masked_q <= ds_masked_i;
        rd_scalar_q <= ds_scalar_i;
        rd_pos_q <= first_base[POS_W-1:POS_W-QUAD_W];
        rd_body_q <= uop_body;
        rd_end_q <= first_end;
        rd_seq_idx_q <= ds_first_idx;
        rd_seq_half_q <= 1'b0;
        rd_seq_loaded_q <= 1'b0;
        rd_seq_group_q <= first_mask_group;
      end
    end
  end

  // EXECUTE STAGE
  wire rd_widen = (rd_op_q == RGV_ALU_WADDU) || (rd_op_q == RGV_ALU_WADD) ||
                  (rd_op_q == RGV_ALU_WSUBU) || (rd_op_q == RGV_ALU_WSUB);
  wire rd_narrow = (rd_op_q == RGV_ALU_NSRL) || (rd_op_q == RGV_ALU_NSRA) ||
                   (rd_op_q == RGV_ALU_NCLIPU) || (rd_op_q == RGV_ALU_NCLIP);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q <= 1'b0;
      ex_ctx_q <= 1'b0;
      ex_mload_q <= 1'b0;
      ex_write_q <= 1'b0;
      ex_last_q <= 1'b0;
      ex_rob_q <= {RGV_ROB_W{1'b0}};
      ex_widen_q <= 1'b0;
      ex_narrow_q <= 1'b0;
      ex_cmp_q <= 1'b0;
      ex_sew_q <= RGV_SEW_8;
      ex_half_q <= 1'b0;
      ex_masked_q <= 1'b0;
      ex_mask_elems_q <= 1'b0;
      ex_pos_q <= {QUAD_W{1'b0}};
      ex_body_q <= {ELEMS_W{1'b0}};
      ex_end_q <= {END_W{1'b0}};
      ex_seq_idx_q <= {IDX_W{1'b0}};
      ex_seq_half_q <= 1'b0;
      ex_seq_loaded_q <= 1'b0;
      ex_seq_group_q <= 2'd0;
    end else begin
      ex_valid_q <= rd_valid_q && !drop_rd;
      if (rd_valid_q) begin
        ex_ctx_q <= rd_ctx_q;
        ex_mload_q <= rd_mload_q;
        ex_write_q <= rd_write_q;
        ex_last_q <= rd_last_q;
        ex_rob_q <= rd_rob_q;
        ex_widen_q <= rd_widen;
        ex_narrow_q <= rd_narrow;
        ex_cmp_q <= rd_op_q[5];
        ex_sew_q <= rd_sew_q;
        ex_half_q <= rd_half_q;
        ex_masked_q <= rd_masked_q;
        ex_mask_elems_q <= rd_masked_q && (rd_op_q != RGV_ALU_MERGE);
        ex_pos_q <= rd_pos_q;
        ex_body_q <= rd_body_q;
        ex_end_q <= rd_end_q;
        ex_seq_idx_q <= rd_seq_idx_q;
        ex_seq_half_q <= rd_seq_half_q;
        ex_seq_loaded_q <= rd_seq_loaded_q;
        ex_seq_group_q <= rd_seq_group_q;
      end
    end
  end

  wire [RGV_EG_W-1:0] ex_vs2 = ex_opd_i[RGV_SLOT_VS2*RGV_EG_W+:RGV_EG_W];
  wire [RGV_EG_W-1:0] ex_vs1 = ex_opd_i[RGV_SLOT_VS1*RGV_EG_W+:RGV_EG_W];
  wire [RGV_EG_W-1:0] unused_opd = ex_opd_i[RGV_SLOT_VD*RGV_EG_W+:RGV_EG_W];

  wire ex_widen = ex_widen_q;
  wire ex_narrow = ex_narrow_q;
  wire ex_cmp = ex_cmp_q;
  wire ex_compute = ex_live && !ex_mload_q;

  // MASK BUFFER
  reg [RGV_EG_W-1:0] mask_buf_q;
  wire [RGV_EG_W+ELEMS_W-1:0] mask_pad = {{ELEMS_W{1'b0}}, mask_buf_q};
  wire [ELEMS_W-1:0] mask_slice = mask_pad[{1'b0, ex_pos_q, 2'b00}+:ELEMS_W];
  wire [ELEMS_W-1:0] ex_active = ex_body_q & (ex_mask_elems_q ? mask_slice : {ELEMS_W{1'b1}});

  always @(posedge clk_i) begin
    if (ex_live && ex_mload_q) mask_buf_q <= ex_vs2;
  end

  // DATAPATH
  wire [RGV_EG_W-1:0] dp_res;
  wire [  HALF_W-1:0] dp_narrow;
  wire [ ELEMS_W-1:0] dp_cmp;
  wire [ ELEMS_W-1:0] dp_sat;

  rgv_alu_dp u_dp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_load_i    (rd_valid_q),
      .rd_op_i      (rd_op_q),
      .rd_sew_i     (rd_sew_q),
      .rd_vv_i      (rd_vv_q),
      .rd_wide_vs2_i(rd_wide_vs2_q),
      .rd_half_i    (rd_half_q),
      .rd_vxrm_i    (rd_vxrm_q),
      .rd_scalar_i  (rd_scalar_q),
      .sel_i        (ex_masked_q ? mask_slice : {ELEMS_W{1'b1}}),
      .vs2_i        (ex_vs2),
      .vs1_i        (ex_vs1),
      .res_o        (dp_res),
      .narrow_o     (dp_narrow),
      .cmp_o        (dp_cmp),
      .sat_o        (dp_sat)
  );

  wire ex_sat = |(dp_sat & ex_active);

  // BYTE ENABLES
  wire [1:0] ex_dst_sew = ex_widen ? ex_sew_q + 2'd1 : ex_sew_q;
  reg [RGV_EG_W-1:0] ex_bmask;
  integer b;
  always @* begin
    for (b = 0; b < RGV_EG_BYTES; b = b + 1) begin
      case (ex_dst_sew)
        RGV_SEW_8:  ex_bmask[8*b+:8] = {8{ex_active[b]}};
        RGV_SEW_16: ex_bmask[8*b+:8] = {8{ex_active[b/2]}};
        default:    ex_bmask[8*b+:8] = {8{ex_active[b/4]}};
      endcase
    end
  end

  // COMPARE COLLECTION
  // The windows hold everything but the compare result, so a result bit passes one
  // AND-OR level into the collected mask.
  reg [RGV_EG_W-1:0] cmp_data_q;
  reg [RGV_EG_W-1:0] cmp_en_q;
  reg [RGV_EG_W-1:0] window_8;
  reg [RGV_EG_W-1:0] window_16;
  reg [RGV_EG_W-1:0] window_32;
  reg [RGV_EG_W-1:0] cmp_window;
  reg [RGV_EG_W-1:0] cmp_hit;
  integer i;
  always @* begin
    for (i = 0; i < RGV_EG_W; i = i + 1) begin
      window_8[i] = (ex_sew_q == RGV_SEW_8) && ex_active[i%16] &&
          (i / 16 == {29'd0, ex_pos_q[4:2]});
      window_16[i] = (ex_sew_q == RGV_SEW_16) && ex_active[i%8] &&
          (i / 8 == {28'd0, ex_pos_q[4:1]});
      window_32[i] = (ex_sew_q != RGV_SEW_8) && (ex_sew_q != RGV_SEW_16) && ex_active[i%4] &&
          (i / 4 == {27'd0, ex_pos_q});
      cmp_window[i] = window_8[i] | window_16[i] | window_32[i];
      cmp_hit[i] = (window_8[i] & dp_cmp[i%16]) | (window_16[i] & dp_cmp[2*(i%8)+1]) |
          (window_32[i] & dp_cmp[4*(i%4)+3]);
    end
  end

  wire [RGV_EG_W-1:0] cmp_data_next = cmp_data_q | cmp_hit;
  wire [RGV_EG_W-1:0] cmp_en_next = cmp_en_q | cmp_window;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_data_q <= {RGV_EG_W{1'b0}};
      cmp_en_q   <= {RGV_EG_W{1'b0}};
    end else if (flush_i) begin
      cmp_data_q <= {RGV_EG_W{1'b0}};
      cmp_en_q   <= {RGV_EG_W{1'b0}};
    end else if (ex_compute && ex_cmp) begin
      cmp_data_q <= ex_write_q ? {RGV_EG_W{1'b0}} : cmp_data_next;
      cmp_en_q   <= ex_write_q ? {RGV_EG_W{1'b0}} : cmp_en_next;
    end
  end

  // NARROWING COLLECTION
  reg [HALF_W-1:0] nar_data_q;
  reg [HALF_W-1:0] nar_en_q;
  reg              nar_sat_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nar_data_q <= {HALF_W{1'b0}};
      nar_en_q   <= {HALF_W{1'b0}};
      nar_sat_q  <= 1'b0;
    end else if (ex_compute && ex_narrow && !ex_half_q) begin
      nar_data_q <= dp_narrow;
      nar_en_q   <= ex_bmask[HALF_W-1:0];
      nar_sat_q  <= ex_sat;
    end
  end

  // WRITE-BACK STAGE
  reg  [RGV_EG_W-1:0] wb_data_q;
  reg  [RGV_EG_W-1:0] wb_bmask_q;
  reg                 wb_sat_q;
  wire                ex_wb = ex_compute && ex_write_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_bmask_q <= {RGV_EG_W{1'b0}};
      wb_sat_q   <= 1'b0;
      wb_last_q  <= 1'b0;
      wb_ctx_q   <= 1'b0;
      wb_rob_q   <= {RGV_ROB_W{1'b0}};
      wb_write_q <= 1'b0;
      wb_end_q   <= {END_W{1'b0}};
    end else begin
      wb_sat_q   <= 1'b0;
      wb_last_q  <= ex_wb && ex_last_q;
      wb_write_q <= ex_wb;
      if (ex_wb) begin
        wb_ctx_q <= ex_ctx_q;
        wb_rob_q <= ex_rob_q;
        wb_end_q <= ex_end_q;
      end
      if (!ex_wb) wb_bmask_q <= {RGV_EG_W{1'b0}};
      else if (ex_cmp) wb_bmask_q <= cmp_en_next;
      else if (ex_narrow) begin
        wb_bmask_q <= {ex_bmask[HALF_W-1:0], nar_en_q};
        wb_sat_q   <= nar_sat_q | ex_sat;
      end else begin
        wb_bmask_q <= ex_bmask;
        wb_sat_q   <= ex_sat;
      end
    end
  end

  always @(posedge clk_i) begin
    if (ex_wb) begin
      if (ex_cmp) wb_data_q <= cmp_data_next;
      else if (ex_narrow) wb_data_q <= {dp_narrow, nar_data_q};
      else wb_data_q <= dp_res;
    end
  end

  assign wb_data_o   = wb_data_q;
  assign wb_bmask_o  = wb_bmask_q;
  assign sat_valid_o = wb_sat_q;
  assign sat_rob_o   = wb_rob_q;

endmodule
