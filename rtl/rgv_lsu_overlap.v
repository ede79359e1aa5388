// Load overlap: the younger unit-stride load held behind a load, the address generator's fields and the older load's stop point and completion.
`include "rgv_widths.vh"

module rgv_lsu_overlap #(
    parameter integer JW_W  = 12,
    parameter integer EL_W  = 10,
    parameter integer PTR_W = 6
) (
    input wire [31:0] base_q,
    input wire clk_i,
    input wire cpl_hold_i,
    input wire [1:0] deew_q,
    input wire [`RGV_CHK_W-1:0] ds_chk_i,
    input wire [`RGV_EEW_W-1:0] ds_eew_i,
    input wire ds_masked_i,
    input wire [`RGV_NUNIT-1:0] ds_prod_i,
    input wire [`RGV_ROB_W-1:0] ds_rob_i,
    input wire [`RGV_XLEN-1:0] ds_rs2_i,
    input wire [`RGV_XLEN-1:0] ds_scalar_i,
    input wire [`RGV_SEW_W-1:0] ds_sew_i,
    input wire [`RGV_REG_W-1:0] ds_vd_i,
    input wire [`RGV_VL_W-1:0] ds_vl_i,
    input wire [`RGV_REG_W-1:0] ds_vs2_i,
    input wire [`RGV_VSTART_W-1:0] ds_vstart_i,
    input wire flush_i,
    input wire formed,
    input wire [1:0] ieew_q,
    input wire [31:0] in_base,
    input wire [1:0] in_deew,
    input wire [1:0] in_eew,
    input wire in_masked,
    input wire [1:0] in_mop,
    input wire [31:0] in_stride,
    input wire [9:0] in_vl,
    input wire [8:0] in_vstart,
    input wire last_grant_i,
    input wire launch,
    input wire ld_stale_i,
    input wire load_main,
    input wire main_busy,
    input wire main_hold,
    input wire masked_q,
    input wire [1:0] mop_q,
    input wire old_done_i,
    input wire [PTR_W-1:0] old_free_i,
    input wire old_held_i,
    input wire [`RGV_ROB_W-1:0] rob_q,
    input wire rst_ni,
    input wire state_run,  // the older load is running
    input wire state_cpl,  // the older load is completing
    input wire store_q,
    input wire [31:0] stride_q,
    input wire take_young,
    input wire [9:0] vl_q,
    input wire [8:0] vstart_q,
    input wire young_drop,
    output reg [31:0] ag_base_q,
    output reg [1:0] ag_eew_q,
    output reg [1:0] ag_ieew_q,
    output reg ag_masked_q,
    output reg [1:0] ag_mop_q,
    output reg [31:0] ag_stride_q,
    output reg [9:0] ag_vl_q,
    output reg [8:0] ag_vstart_q,
    output reg agen_young_q,
    output reg bank_q,  // load buffer bank of the main context
    output wire old_cpl,
    output reg [`RGV_ROB_W-1:0] ot_rob_q,
    output wire [EL_W-1:0] ot_stop,
    output wire promote,
    output wire promote_early,
    output reg [31:0] y_base_q,
    output reg [3:0] y_chk_q,
    output reg [1:0] y_eew_q,
    output reg y_masked_q,
    output reg [`RGV_NUNIT-1:0] y_prod_q,
    output reg y_restart_q,  // the older load met an error answer, so the younger reads again
    output reg [`RGV_ROB_W-1:0] y_rob_q,
    output reg [1:0] y_sew_q,
    output reg [31:0] y_stride_q,
    output reg y_valid_q,
    output reg [`RGV_REG_W-1:0] y_vd_q,
    output reg [9:0] y_vl_q,
    output reg [`RGV_REG_W-1:0] y_vs2_q,
    output reg [8:0] y_vstart_q
);

  `include "rgv_defines.vh"

  // PROMOTION
  // A unit-stride load taken behind a load waits here until the older one completes. Its
  // reads go ahead on the address generator, and it requests no micro-op before then.
  // The younger normally moves up in the cycle after the older has been granted its last write
  // micro-op, and the older then completes from the sequencer's record of its last writes. The
  // grant is registered first, so it does not reach the context registers. After a fault of
  // the older the younger waits for the older's completion, and one that must read again also
  // waits until the answers of its dropped reads have gone, so that none is taken as its own.

  reg last_granted_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_granted_q <= 1'b0;
    else last_granted_q <= last_grant_i && !flush_i;
  end
  assign promote_early = y_valid_q && !y_restart_q && state_run && !store_q && formed &&
                       last_granted_q && !old_held_i && !flush_i;
  wire promote_late = y_valid_q && !flush_i && (!main_busy || (state_cpl && !main_hold)) &&
                      !(y_restart_q && ld_stale_i);
  assign promote = promote_early || promote_late;

  // the older load's stop point and completion
  reg [8:0] ot_vstart_q;
  reg [1:0] ot_deew_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ot_rob_q <= {RGV_ROB_W{1'b0}};
      ot_vstart_q <= 9'd0;
      ot_deew_q <= RGV_SEW_8;
    end else if (promote_early) begin
      ot_rob_q <= rob_q;
      ot_vstart_q <= vstart_q;
      ot_deew_q <= deew_q;
    end
  end
  assign old_cpl = old_done_i && !cpl_hold_i;
  wire [JW_W-1:0] ot_free_j = {2'd0, old_free_i, 4'd0};
  wire [JW_W-1:0] ot_free_elem = ot_free_j >> ot_deew_q;

  // Groups stay below 32, so the element index has no higher bits.
  wire unused_ot_bits = &{1'b0, ot_free_elem[JW_W-1:EL_W]};
  assign ot_stop = (ot_free_elem[EL_W-1:0] < {1'b0, ot_vstart_q}) ? {1'b0, ot_vstart_q}
                                                                           : ot_free_elem[EL_W-1:0];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_valid_q <= 1'b0;
      y_restart_q <= 1'b0;
      y_masked_q <= 1'b0;
      y_vd_q <= {RGV_REG_W{1'b0}};
      y_vs2_q <= {RGV_REG_W{1'b0}};
      y_base_q <= 32'd0;
      y_stride_q <= 32'd0;
      y_sew_q <= RGV_SEW_8;
      y_eew_q <= RGV_SEW_8;
      y_vl_q <= 10'd0;
      y_vstart_q <= 9'd0;
      y_rob_q <= {RGV_ROB_W{1'b0}};
      y_chk_q <= 4'd0;
      y_prod_q <= {RGV_NUNIT{1'b0}};
    end else if (flush_i || promote) begin
      y_valid_q   <= 1'b0;
      y_restart_q <= 1'b0;
    end else if (take_young) begin
      y_valid_q <= 1'b1;
      y_restart_q <= 1'b0;
      y_masked_q <= ds_masked_i;
      y_vd_q <= ds_vd_i;
      y_vs2_q <= ds_vs2_i;
      y_base_q <= ds_scalar_i;
      y_stride_q <= ds_rs2_i;
      y_sew_q <= ds_sew_i;
      y_eew_q <= ds_eew_i;
      y_vl_q <= ds_vl_i;
      y_vstart_q <= ds_vstart_i;
      y_rob_q <= ds_rob_i;
      y_chk_q <= ds_chk_i;
      y_prod_q <= ds_prod_i;
    end else if (young_drop) begin
      y_restart_q <= 1'b1;
    end
  end

  // GENERATOR FIELDS
  // The generator takes its fields from registers of its own, loaded with those of the
  // instruction whose reads it forms, so no select sits in front of it.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agen_young_q <= 1'b0;
      bank_q <= 1'b0;
      ag_mop_q <= RGV_MOP_UNIT;
      ag_masked_q <= 1'b0;
      ag_base_q <= 32'd0;
      ag_stride_q <= 32'd0;
      ag_eew_q <= RGV_SEW_8;
      ag_ieew_q <= RGV_SEW_8;
      ag_vl_q <= 10'd0;
      ag_vstart_q <= 9'd0;
    end else begin
      if (flush_i || promote || young_drop) agen_young_q <= 1'b0;
      else if (launch) agen_young_q <= 1'b1;
      if (promote && !flush_i) bank_q <= !bank_q;

      if (flush_i) begin
        // the next instruction loads them
      end else if (load_main) begin
        ag_mop_q <= in_mop;
        ag_masked_q <= in_masked;
        ag_base_q <= in_base;
        ag_stride_q <= in_stride;
        ag_eew_q <= in_deew;
        ag_ieew_q <= in_eew;
        ag_vl_q <= in_vl;
        ag_vstart_q <= in_vstart;
      end else if (launch) begin
        ag_mop_q <= RGV_MOP_UNIT;
        ag_masked_q <= ds_masked_i;
        ag_base_q <= ds_scalar_i;
        ag_stride_q <= ds_rs2_i;
        ag_eew_q <= ds_eew_i;
        ag_ieew_q <= ds_eew_i;
        ag_vl_q <= ds_vl_i;
        ag_vstart_q <= ds_vstart_i;
      end else if (young_drop) begin
        ag_mop_q <= mop_q;
        ag_masked_q <= masked_q;
        ag_base_q <= base_q;
        ag_stride_q <= stride_q;
        ag_eew_q <= deew_q;
        ag_ieew_q <= ieew_q;
        ag_vl_q <= vl_q;
        ag_vstart_q <= vstart_q;
      end
    end
  end

endmodule
