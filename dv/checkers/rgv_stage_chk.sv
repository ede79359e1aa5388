module rgv_stage_chk (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [  4:0] ds_valid_o,
    input logic         alloc_valid_o,
    input logic         flush_i,
    input logic         trap_hold_i,
    input logic         cmt_err_i,
    input logic         st_valid_o,
    input logic [  5:0] st_op_o,
    input logic         st_masked_o,
    input logic [  1:0] st_opnd_o,
    input logic         st_wide_vs2_o,
    input logic [  4:0] st_vd_o,
    input logic [  4:0] st_vs1_o,
    input logic [  4:0] st_vs2_o,
    input logic [ 31:0] st_scalar_o,
    input logic [ 31:0] st_rs2_o,
    input logic [  1:0] st_sew_o,
    input logic [  1:0] st_lmul_o,
    input logic [  9:0] st_vl_o,
    input logic [  8:0] st_vstart_o,
    input logic [  1:0] st_vxrm_o,
    input logic [  3:0] st_chk_o,
    input logic [  1:0] st_mop_o,
    input logic [  1:0] st_eew_o,
    input logic [  5:0] ds_op_o,
    input logic         ds_masked_o,
    input logic [  1:0] ds_opnd_o,
    input logic         ds_wide_vs2_o,
    input logic [  4:0] ds_vd_o,
    input logic [  4:0] ds_vs1_o,
    input logic [  4:0] ds_vs2_o,
    input logic [ 31:0] ds_scalar_o,
    input logic [ 31:0] ds_rs2_o,
    input logic [  1:0] ds_sew_o,
    input logic [  1:0] ds_lmul_o,
    input logic [  9:0] ds_vl_o,
    input logic [  8:0] ds_vstart_o,
    input logic [  1:0] ds_vxrm_o,
    input logic [  3:0] ds_chk_o,
    input logic [  1:0] ds_mop_o,
    input logic [  1:0] ds_eew_o
);

  // STAGED COPY
  // What the units took from the staging bus, and whether it still stands for the
  // instruction in the dispatch stage.
  localparam int FieldsW = 6 + 1 + 2 + 1 + 5 + 5 + 5 + 32 + 32 + 2 + 2 + 10 + 9 + 2 + 4 + 2 + 2;

  logic [FieldsW-1:0] st_fields;
  logic [FieldsW-1:0] ds_fields;
  logic [FieldsW-1:0] staged_q;
  logic               staged_valid_q;

  assign st_fields = {
    st_op_o,
    st_masked_o,
    st_opnd_o,
    st_wide_vs2_o,
    st_vd_o,
    st_vs1_o,
    st_vs2_o,
    st_scalar_o,
    st_rs2_o,
    st_sew_o,
    st_lmul_o,
    st_vl_o,
    st_vstart_o,
    st_vxrm_o,
    st_chk_o,
    st_mop_o,
    st_eew_o
  };
  assign ds_fields = {
    ds_op_o,
    ds_masked_o,
    ds_opnd_o,
    ds_wide_vs2_o,
    ds_vd_o,
    ds_vs1_o,
    ds_vs2_o,
    ds_scalar_o,
    ds_rs2_o,
    ds_sew_o,
    ds_lmul_o,
    ds_vl_o,
    ds_vstart_o,
    ds_vxrm_o,
    ds_chk_o,
    ds_mop_o,
    ds_eew_o
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_valid_q <= 1'b0;
      staged_q <= '0;
    end else if (flush_i) begin
      staged_valid_q <= 1'b0;
    end else if (st_valid_o) begin
      staged_valid_q <= 1'b1;
      staged_q <= st_fields;
    end else if (alloc_valid_o) begin
      staged_valid_q <= 1'b0;
    end
  end

  // HANDSHAKE
  dispatch_of_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_o != '0 |-> staged_valid_q);

  staged_fields_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_o != '0 |-> ds_fields == staged_q);

  no_staging_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> !st_valid_o);

  // nothing reaches a unit while grants are held, and only a held error allocates then
  no_dispatch_under_trap_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trap_hold_i |-> ds_valid_o == '0);

  no_allocation_under_trap_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trap_hold_i && alloc_valid_o |-> cmt_err_i);

endmodule

bind rgv_issue rgv_stage_chk u_stage_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ds_valid_o   (ds_valid_o),
    .alloc_valid_o(alloc_valid_o),
    .flush_i      (flush_i),
    .trap_hold_i  (trap_hold_i),
    .cmt_err_i    (cmt_err_i),
    .st_valid_o   (st_valid_o),
    .st_op_o      (st_op_o),
    .st_masked_o  (st_masked_o),
    .st_opnd_o    (st_opnd_o),
    .st_wide_vs2_o(st_wide_vs2_o),
    .st_vd_o      (st_vd_o),
    .st_vs1_o     (st_vs1_o),
    .st_vs2_o     (st_vs2_o),
    .st_scalar_o  (st_scalar_o),
    .st_rs2_o     (st_rs2_o),
    .st_sew_o     (st_sew_o),
    .st_lmul_o    (st_lmul_o),
    .st_vl_o      (st_vl_o),
    .st_vstart_o  (st_vstart_o),
    .st_vxrm_o    (st_vxrm_o),
    .st_chk_o     (st_chk_o),
    .st_mop_o     (st_mop_o),
    .st_eew_o     (st_eew_o),
    .ds_op_o      (ds_op_o),
    .ds_masked_o  (ds_masked_o),
    .ds_opnd_o    (ds_opnd_o),
    .ds_wide_vs2_o(ds_wide_vs2_o),
    .ds_vd_o      (ds_vd_o),
    .ds_vs1_o     (ds_vs1_o),
    .ds_vs2_o     (ds_vs2_o),
    .ds_scalar_o  (ds_scalar_o),
    .ds_rs2_o     (ds_rs2_o),
    .ds_sew_o     (ds_sew_o),
    .ds_lmul_o    (ds_lmul_o),
    .ds_vl_o      (ds_vl_o),
    .ds_vstart_o  (ds_vstart_o),
    .ds_vxrm_o    (ds_vxrm_o),
    .ds_chk_o     (ds_chk_o),
    .ds_mop_o     (ds_mop_o),
    .ds_eew_o     (ds_eew_o)
);
