// Multiply unit pipeline: RD, EX1, EX2 and EX3 stages, the mask buffer, write-back and completion.
`include "rgv_widths.vh"

module rgv_mul_pipe #(
    parameter integer MOFF_W = 5,                 // mask window offset, in 4-bit steps
    parameter integer END_W  = `RGV_VSTART_W + 1  // element after a destination group, up to 512
) (
    input  wire                     clk_i,
    input  wire                     ds_a_signed,
    input  wire                     ds_acc,
    input  wire                     ds_b_signed,
    input  wire                     ds_high,
    input  wire                     ds_masked_i,
    input  wire [   `RGV_ROB_W-1:0] ds_rob_i,
    input  wire [    `RGV_XLEN-1:0] ds_scalar_rep,
    input  wire [   `RGV_SEW_W-1:0] ds_sew_i,
    input  wire                     ds_smul,
    input  wire                     ds_sub,
    input  wire                     ds_vx,
    input  wire [  `RGV_VXRM_W-1:0] ds_vxrm_i,
    input  wire                     ds_wide,
    input  wire                     ex1_live,
    input  wire [ `RGV_OPNDS_W-1:0] ex_opd_i,
    input  wire                     first_ctx,
    input  wire                     first_gnt,
    input  wire                     first_single,
    input  wire                     flush_i,
    input  wire                     ins_a_signed_q,
    input  wire                     ins_acc_q,
    input  wire                     ins_b_signed_q,
    input  wire                     ins_high_q,
    input  wire                     ins_masked_q,
    input  wire [   `RGV_ROB_W-1:0] ins_rob_q,
    input  wire [    `RGV_XLEN-1:0] ins_scalar_q,
    input  wire [              1:0] ins_sew_q,
    input  wire                     ins_smul_q,
    input  wire                     ins_sub_q,
    input  wire                     ins_vx_q,
    input  wire [              1:0] ins_vxrm_q,
    input  wire                     ins_wide_q,
    input  wire [       MOFF_W-1:0] mask_offset,
    input  wire                     rd_drop,
    input  wire                     rewind,
    input  wire                     rst_ni,
    input  wire                     seq_active_q,
    input  wire                     seq_ctx_q,
    input  wire                     seq_gnt,
    input  wire                     seq_last_uop,
    input  wire [`RGV_EG_BYTES-1:0] uop_body,
    input  wire [              1:0] uop_eew,
    input  wire [   `RGV_GEG_W-1:0] uop_eg,
    input  wire [        END_W-1:0] uop_end,
    input  wire                     uop_mload,
    output reg                      ex1_ctx_q,
    output reg  [   `RGV_GEG_W-1:0] ex1_eg_q,
    output reg                      ex1_mload_q,
    output reg                      ex1_valid_q,
    output reg                      ex1_wr_q,
    output reg                      rd_ctx_q,
    output reg  [   `RGV_GEG_W-1:0] rd_eg_q,
    output reg                      rd_mload_q,
    output reg                      rd_valid_q,
    output reg                      rd_wr_q,
    output wire [   `RGV_ROB_W-1:0] sat_rob_o,
    output wire                     sat_valid_o,
    output wire [    `RGV_EG_W-1:0] wb_bmask_o,
    output wire [    `RGV_EG_W-1:0] wb_data_o,
    output reg  [   `RGV_ROB_W-1:0] wb_rob_q,
    output reg                      wb_ctx_q,
    output reg  [        END_W-1:0] wb_end_q,
    output reg                      wb_wr_q,
    output reg                      wb_last_q        // the last write-back of an instruction
);

  `include "rgv_defines.vh"

  localparam integer EG_W = RGV_EG_W;
  localparam integer EG_BYTES = RGV_EG_BYTES;
  localparam integer ROB_W = RGV_ROB_W;
  localparam integer XLEN = RGV_XLEN;
  localparam integer GEG_W = RGV_GEG_W;  // element group within an LMUL 8 group

  // RD STAGE

  reg                rd_last_q;
  reg [   ROB_W-1:0] rd_rob_q;
  reg [EG_BYTES-1:0] rd_body_q;
  reg [  MOFF_W-1:0] rd_moff_q;
  reg [         1:0] rd_eew_q;
  reg                rd_masked_q;
  reg [    XLEN-1:0] rd_scalar_q;
  reg                rd_vx_q;
  reg [         1:0] rd_sew_q;
  reg                rd_wide_q;
  reg                rd_a_signed_q;
  reg                rd_b_signed_q;
  reg                rd_high_q;
  reg                rd_acc_q;
  reg                rd_sub_q;
  reg                rd_smul_q;
  reg [         1:0] rd_vxrm_q;
  reg [   END_W-1:0] rd_end_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q    <= 1'b0;
      rd_ctx_q      <= 1'b0;
      rd_mload_q    <= 1'b0;
      rd_wr_q       <= 1'b0;
      rd_last_q     <= 1'b0;
      rd_rob_q      <= {ROB_W{1'b0}};
      rd_eg_q       <= {GEG_W{1'b0}};
      rd_body_q     <= {EG_BYTES{1'b0}};
      rd_moff_q     <= {MOFF_W{1'b0}};
      rd_eew_q      <= RGV_SEW_8;
      rd_masked_q   <= 1'b0;
      rd_scalar_q   <= {XLEN{1'b0}};
      rd_vx_q       <= 1'b0;
      rd_sew_q      <= RGV_SEW_8;
      rd_wide_q     <= 1'b0;
      rd_a_signed_q <= 1'b0;
      rd_b_signed_q <= 1'b0;
      rd_high_q     <= 1'b0;
      rd_acc_q      <= 1'b0;
      rd_sub_q      <= 1'b0;
      rd_smul_q     <= 1'b0;
      rd_vxrm_q     <= RGV_VXRM_RNU;
      rd_end_q      <= {END_W{1'b0}};
    end else if (flush_i || rewind) begin
      rd_valid_q <= 1'b0;
      rd_mload_q <= 1'b0;
      rd_wr_q    <= 1'b0;
    end else if (seq_gnt | first_gnt) begin
      // a first micro-op takes its context from the dispatch bus
      rd_valid_q    <= 1'b1;
      rd_ctx_q      <= seq_active_q ? seq_ctx_q : first_ctx;
      rd_mload_q    <= uop_mload;
      rd_wr_q       <= ~uop_mload;
      rd_last_q     <= seq_active_q ? seq_last_uop : first_single;
      rd_rob_q      <= seq_active_q ? ins_rob_q : ds_rob_i;
      rd_eg_q       <= uop_eg;
      rd_body_q     <= uop_body;
      rd_moff_q     <= mask_offset;
      rd_eew_q      <= uop_eew;
      rd_masked_q   <= seq_active_q ? ins_masked_q : ds_masked_i;
      rd_scalar_q   <= seq_active_q ? ins_scalar_q : ds_scalar_rep;
      rd_vx_q       <= seq_active_q ? ins_vx_q : ds_vx;
      rd_sew_q      <= seq_active_q ? ins_sew_q : ds_sew_i;
      rd_wide_q     <= seq_active_q ? ins_wide_q : ds_wide;
      rd_a_signed_q <= seq_active_q ? ins_a_signed_q : ds_a_signed;
      rd_b_signed_q <= seq_active_q ? ins_b_signed_q : ds_b_signed;
      rd_high_q     <= seq_active_q ? ins_high_q : ds_high;
      rd_acc_q      <= seq_active_q ? ins_acc_q : ds_acc;
      rd_sub_q      <= seq_active_q ? ins_sub_q : ds_sub;
      rd_smul_q     <= seq_active_q ? ins_smul_q : ds_smul;
      rd_vxrm_q     <= seq_active_q ? ins_vxrm_q : ds_vxrm_i;
      rd_end_q      <= uop_end;
    end else begin
      rd_valid_q <= 1'b0;
      rd_mload_q <= 1'b0;
      rd_wr_q    <= 1'b0;
    end
  end

  // EX1 STAGE
  reg                 ex1_last_q;
  reg  [   ROB_W-1:0] ex1_rob_q;
  reg  [EG_BYTES-1:0] ex1_body_q;
  reg  [  MOFF_W-1:0] ex1_moff_q;
  reg  [         1:0] ex1_eew_q;
  reg                 ex1_masked_q;
  reg  [    XLEN-1:0] ex1_scalar_q;
  reg                 ex1_vx_q;
  reg  [         1:0] ex1_sew_q;
  reg                 ex1_wide_q;
  reg                 ex1_half_q;
  reg                 ex1_a_signed_q;
  reg                 ex1_b_signed_q;
  reg                 ex1_high_q;
  reg                 ex1_acc_q;
  reg                 ex1_sub_q;
  reg                 ex1_smul_q;
  reg  [         1:0] ex1_vxrm_q;
  reg  [   END_W-1:0] ex1_end_q;

  wire                rd_pass = rd_valid_q & ~rd_drop;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex1_valid_q    <= 1'b0;
      ex1_ctx_q      <= 1'b0;
      ex1_mload_q    <= 1'b0;
      ex1_wr_q       <= 1'b0;
      ex1_last_q     <= 1'b0;
      ex1_rob_q      <= {ROB_W{1'b0}};
      ex1_eg_q       <= {GEG_W{1'b0}};
      ex1_body_q     <= {EG_BYTES{1'b0}};
      ex1_moff_q     <= {MOFF_W{1'b0}};
      ex1_eew_q      <= RGV_SEW_8;
      ex1_masked_q   <= 1'b0;
      ex1_scalar_q   <= {XLEN{1'b0}};
      ex1_vx_q       <= 1'b0;
      ex1_sew_q      <= RGV_SEW_8;
      ex1_wide_q     <= 1'b0;
      ex1_half_q     <= 1'b0;
      ex1_a_signed_q <= 1'b0;
      ex1_b_signed_q <= 1'b0;
      ex1_high_q     <= 1'b0;
      ex1_acc_q      <= 1'b0;
      ex1_sub_q      <= 1'b0;
      ex1_smul_q     <= 1'b0;
      ex1_vxrm_q     <= RGV_VXRM_RNU;
      ex1_end_q      <= {END_W{1'b0}};
    end else begin
      ex1_valid_q    <= rd_pass;
      ex1_ctx_q      <= rd_ctx_q;
      ex1_mload_q    <= rd_pass & rd_mload_q;
      ex1_wr_q       <= rd_pass & rd_wr_q;
      ex1_last_q     <= rd_pass & rd_last_q;
      ex1_rob_q      <= rd_rob_q;
      ex1_eg_q       <= rd_eg_q;
      ex1_body_q     <= rd_body_q;
      ex1_moff_q     <= rd_moff_q;
      ex1_eew_q      <= rd_eew_q;
      ex1_masked_q   <= rd_masked_q;
      ex1_scalar_q   <= rd_scalar_q;
      ex1_vx_q       <= rd_vx_q;
      ex1_sew_q      <= rd_sew_q;
      ex1_wide_q     <= rd_wide_q;
      ex1_half_q     <= rd_eg_q[0];
      ex1_a_signed_q <= rd_a_signed_q;
      ex1_b_signed_q <= rd_b_signed_q;
      ex1_high_q     <= rd_high_q;
      ex1_acc_q      <= rd_acc_q;
      ex1_sub_q      <= rd_sub_q;
      ex1_smul_q     <= rd_smul_q;
      ex1_vxrm_q     <= rd_vxrm_q;
      ex1_end_q      <= rd_end_q;
    end
  end

  wire [EG_W-1:0] ex1_vs2 = ex_opd_i[RGV_SLOT_VS2*EG_W+:EG_W];
  wire [EG_W-1:0] ex1_vs1 = ex_opd_i[RGV_SLOT_VS1*EG_W+:EG_W];
  wire [EG_W-1:0] ex1_vd = ex_opd_i[RGV_SLOT_VD*EG_W+:EG_W];

  // MASK BUFFER
  // Loaded at EX1 of the mask load. A micro-op granted later takes its mask bits in its
  // own EX1, so older micro-ops have already taken theirs from the previous v0 group.
  reg  [EG_W-1:0] mask_q;

  always @(posedge clk_i) begin
    if (ex1_mload_q && ex1_live) begin
      mask_q <= ex1_vs2;
    end
  end

  wire [EG_W+EG_BYTES-1:0] mask_padded = {{EG_BYTES{1'b0}}, mask_q};
  wire [EG_BYTES-1:0] mask_window = mask_padded[{1'b0, ex1_moff_q, 2'b00}+:EG_BYTES];
  reg [EG_BYTES-1:0] mask_bytes;
  integer mask_byte;

  always @(*) begin
    for (mask_byte = 0; mask_byte < EG_BYTES; mask_byte = mask_byte + 1) begin
      case (ex1_eew_q)
        RGV_SEW_8: mask_bytes[mask_byte] = mask_window[mask_byte];
        RGV_SEW_16: mask_bytes[mask_byte] = mask_window[mask_byte>>1];
        default: mask_bytes[mask_byte] = mask_window[mask_byte>>2];
      endcase
    end
  end

  wire [EG_BYTES-1:0] ex1_active = ex1_body_q & (ex1_masked_q ? mask_bytes : {EG_BYTES{1'b1}});

  // DATAPATH
  wire [EG_W-1:0] ex3_result;
  wire [EG_BYTES-1:0] ex3_sat;

  rgv_mul_dp u_dp (
      .clk_i         (clk_i),
      .ex1_vs2_i     (ex1_vs2),
      .ex1_vs1_i     (ex1_vs1),
      .ex1_vd_i      (ex1_vd),
      .ex1_scalar_i  (ex1_scalar_q),
      .ex1_vx_i      (ex1_vx_q),
      .ex1_sew_i     (ex1_sew_q),
      .ex1_wide_i    (ex1_wide_q),
      .ex1_half_i    (ex1_half_q),
      .ex1_a_signed_i(ex1_a_signed_q),
      .ex1_b_signed_i(ex1_b_signed_q),
      .ex1_high_i    (ex1_high_q),
      .ex1_acc_i     (ex1_acc_q),
      .ex1_sub_i     (ex1_sub_q),
      .ex1_smul_i    (ex1_smul_q),
      .ex1_vxrm_i    (ex1_vxrm_q),
      .ex3_result_o  (ex3_result),
      .ex3_sat_o     (ex3_sat)
  );

  // EX2 AND EX3 STAGES
  reg                 ex2_ctx_q;
  reg                 ex2_wr_q;
  reg                 ex2_last_q;
  reg  [   ROB_W-1:0] ex2_rob_q;
  reg  [EG_BYTES-1:0] ex2_active_q;
  reg  [   END_W-1:0] ex2_end_q;
  reg                 ex3_ctx_q;
  reg                 ex3_wr_q;
  reg                 ex3_last_q;
  reg  [   ROB_W-1:0] ex3_rob_q;
  reg  [EG_BYTES-1:0] ex3_active_q;
  reg  [   END_W-1:0] ex3_end_q;

  wire                ex1_write = ex1_wr_q & ex1_live;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex2_ctx_q    <= 1'b0;
      ex2_wr_q     <= 1'b0;
      ex2_last_q   <= 1'b0;
      ex2_rob_q    <= {ROB_W{1'b0}};
      ex2_active_q <= {EG_BYTES{1'b0}};
      ex2_end_q    <= {END_W{1'b0}};
      ex3_ctx_q    <= 1'b0;
      ex3_wr_q     <= 1'b0;
      ex3_last_q   <= 1'b0;
      ex3_rob_q    <= {ROB_W{1'b0}};
      ex3_active_q <= {EG_BYTES{1'b0}};
      ex3_end_q    <= {END_W{1'b0}};
    end else begin
      ex2_ctx_q    <= ex1_ctx_q;
      ex2_wr_q     <= ex1_write;
      ex2_last_q   <= ex1_last_q & ex1_live;
      ex2_rob_q    <= ex1_rob_q;
      ex2_active_q <= ex1_write ? ex1_active : {EG_BYTES{1'b0}};
      ex2_end_q    <= ex1_end_q;
      ex3_ctx_q    <= ex2_ctx_q;
      ex3_wr_q     <= ex2_wr_q & ~flush_i;
      ex3_last_q   <= ex2_last_q & ~flush_i;
      ex3_rob_q    <= ex2_rob_q;
      ex3_active_q <= flush_i ? {EG_BYTES{1'b0}} : ex2_active_q;
      ex3_end_q    <= ex2_end_q;
    end
  end

  // WRITE-BACK REGISTERS
  reg [EG_W-1:0] wb_data_q;
  reg [EG_BYTES-1:0] wb_bytes_q;
  reg sat_valid_q;

  always @(posedge clk_i) begin
    wb_data_q <= ex3_result;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_bytes_q  <= {EG_BYTES{1'b0}};
      wb_wr_q     <= 1'b0;
      wb_end_q    <= {END_W{1'b0}};
      sat_valid_q <= 1'b0;
      wb_rob_q    <= {ROB_W{1'b0}};
      wb_ctx_q    <= 1'b0;
      wb_last_q   <= 1'b0;
    end else if (flush_i) begin
      wb_bytes_q  <= {EG_BYTES{1'b0}};
      wb_wr_q     <= 1'b0;
      sat_valid_q <= 1'b0;
      wb_last_q   <= 1'b0;
    end else begin
      wb_bytes_q  <= ex3_active_q;
      wb_wr_q     <= ex3_wr_q;
      wb_end_q    <= ex3_end_q;
      sat_valid_q <= ex3_wr_q & (|(ex3_sat & ex3_active_q));
      wb_rob_q    <= ex3_rob_q;
      wb_ctx_q    <= ex3_ctx_q;
      wb_last_q   <= ex3_last_q;
    end
  end

  genvar wb_byte;
  generate
    for (wb_byte = 0; wb_byte < EG_BYTES; wb_byte = wb_byte + 1) begin : g_bmask
      assign wb_bmask_o[8*wb_byte+:8] = {8{wb_bytes_q[wb_byte]}};
    end
  endgenerate

  assign wb_data_o   = wb_data_q;
  assign sat_valid_o = sat_valid_q;
  assign sat_rob_o   = wb_rob_q;

endmodule
