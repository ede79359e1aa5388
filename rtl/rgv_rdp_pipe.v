// Reduction and permute unit pipeline: read, execute and write-back stages, the mask buffer, the accumulator and completion.
`include "rgv_widths.vh"

module rgv_rdp_pipe #(
    parameter integer SRC_W = 8,                 // signed source element group of a slide
    parameter integer END_W = `RGV_VSTART_W + 1  // element after a destination group, up to 512
) (
    input  wire                   clk_i,
    input  wire                   ds_idle,
    input  wire [ `RGV_ROB_W-1:0] ds_rob_i,
    input  wire                   ex_live,
    input  wire [2*`RGV_EG_W-1:0] ex_opd_i,      // operand slots vs2 and vs1
    input  wire                   flush_i,
    input  wire                   gnt,
    input  wire [ `RGV_ROB_W-1:0] in_rob_q,
    input  wire [  `RGV_XLEN-1:0] in_scalar_q,
    input  wire [            1:0] in_sew_q,
    input  wire                   is_widen,
    input  wire                   mask_use,
    input  wire                   rd_drop,
    input  wire [            2:0] red_fn,
    input  wire                   rewind,
    input  wire                   rp_wbkill_i,
    input  wire [            2:0] rq_kind_q,
    input  wire [            3:0] rq_lb_q,
    input  wire                   rq_tail_q,
    input  wire [`RGV_ECNT_W-1:0] rq_ub_q,
    input  wire                   rq_zero_hi_q,
    input  wire                   rq_zero_lo_q,
    input  wire                   rst_ni,
    input  wire [`RGV_ECNT_W-1:0] slide_shift,
    input  wire [ `RGV_GEG_W-1:0] sq_eg_q,
    input  wire [      SRC_W-1:0] sq_src_q,
    input  wire                   stop_frozen,
    input  wire [ `RGV_ROB_W-1:0] stop_rob_o,
    output wire [  `RGV_XLEN-1:0] cpl_data_o,
    output wire [ `RGV_ROB_W-1:0] cpl_rob_o,
    output wire                   cpl_valid_o,
    output reg  [ `RGV_GEG_W-1:0] ex_eg_q,
    output reg  [            2:0] ex_kind_q,
    output reg  [      SRC_W-1:0] ex_src_q,
    output reg                    ex_valid_q,
    output reg  [ `RGV_GEG_W-1:0] rd_eg_q,
    output reg  [            2:0] rd_kind_q,
    output reg  [      SRC_W-1:0] rd_src_q,
    output reg                    rd_valid_q,
    output wire [ `RGV_ROB_W-1:0] sat_rob_o,
    output wire                   sat_valid_o,
    output wire                   tree_head,
    output wire [  `RGV_EG_W-1:0] wb_bmask_o,
    output wire [  `RGV_EG_W-1:0] wb_data_o,
    output reg  [      END_W-1:0] wb_end_q,
    output reg  [ `RGV_ROB_W-1:0] wb_rob_q,
    // WRITE-BACK REGISTERS
    // The write-back valid flag is kept for the bound checker only.
    /* verilator lint_off UNUSEDSIGNAL */
    output reg                    wb_valid_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "rgv_defines.vh"

  localparam integer EG_W = RGV_EG_W;
  localparam integer ROB_W = RGV_ROB_W;
  localparam integer XLEN = RGV_XLEN;
  localparam integer GEG_W = RGV_GEG_W;  // element group within an LMUL 8 group
  localparam integer CNT_W = RGV_ECNT_W;  // element count inside a group, 0 to 16
  localparam integer SHIFT_W = RGV_ECNT_W;  // slide shift in bytes, 0 to 16
  localparam [2:0] UOP_MASK = 3'd0;  // mask-buffer load
  localparam [2:0] UOP_RED = 3'd1;  // reduction source group
  localparam [2:0] UOP_RWR = 3'd2;  // reduction result write
  localparam [2:0] UOP_SLIDE = 3'd3;
  localparam [2:0] UOP_MVXS = 3'd4;
  localparam [2:0] UOP_MVSX = 3'd5;

  // READ STAGE
  // Each micro-op carries what its execute stage needs, because the next
  // instruction can be dispatched once the last micro-op is granted. The
  // group index travels along so that a replay can resume at a killed group.
  reg               rd_last_q;
  reg [        3:0] rd_lb_q;
  reg [  CNT_W-1:0] rd_ub_q;
  reg               rd_zero_lo_q;
  reg               rd_zero_hi_q;
  reg [        2:0] rd_fn_q;
  reg [        1:0] rd_sew_q;
  reg               rd_widen_q;
  reg               rd_masked_q;
  reg [SHIFT_W-1:0] rd_shift_q;
  reg [  ROB_W-1:0] rd_rob_q;
  reg [   XLEN-1:0] rd_scalar_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_kind_q <= UOP_MASK;
      rd_last_q <= 1'b0;
      rd_eg_q <= {GEG_W{1'b0}};
      rd_src_q <= {SRC_W{1'b0}};
      rd_lb_q <= 4'd0;
      rd_ub_q <= {CNT_W{1'b0}};
      rd_zero_lo_q <= 1'b0;
      rd_zero_hi_q <= 1'b0;
      rd_fn_q <= 3'd0;
      rd_sew_q <= RGV_SEW_8;
      rd_widen_q <= 1'b0;
      rd_masked_q <= 1'b0;
      rd_shift_q <= {SHIFT_W{1'b0}};
      rd_rob_q <= {ROB_W{1'b0}};
      rd_scalar_q <= {XLEN{1'b0}};
    end else begin
      rd_valid_q <= gnt & ~rewind & ~flush_i;
      if (gnt) begin
        rd_kind_q <= rq_kind_q;
        rd_last_q <= rq_tail_q & (rq_kind_q != UOP_RED);
        rd_eg_q <= sq_eg_q;
        rd_src_q <= sq_src_q;
        rd_lb_q <= rq_lb_q;
        rd_ub_q <= rq_ub_q;
        rd_zero_lo_q <= rq_zero_lo_q;
        rd_zero_hi_q <= rq_zero_hi_q;
        rd_fn_q <= red_fn;
        rd_sew_q <= in_sew_q;
        rd_widen_q <= is_widen;
        rd_masked_q <= mask_use;
        rd_shift_q <= slide_shift;
        rd_rob_q <= in_rob_q;
        rd_scalar_q <= in_scalar_q;
      end
    end
  end

  // EXECUTE STAGE
  reg               ex_last_q;
  reg [        3:0] ex_lb_q;
  reg [  CNT_W-1:0] ex_ub_q;
  reg               ex_zero_lo_q;
  reg               ex_zero_hi_q;
  reg [        2:0] ex_fn_q;
  reg [        1:0] ex_sew_q;
  reg               ex_widen_q;
  reg               ex_masked_q;
  reg [SHIFT_W-1:0] ex_shift_q;
  reg [  ROB_W-1:0] ex_rob_q;
  reg [   XLEN-1:0] ex_scalar_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q <= 1'b0;
      ex_kind_q <= UOP_MASK;
      ex_last_q <= 1'b0;
      ex_eg_q <= {GEG_W{1'b0}};
      ex_src_q <= {SRC_W{1'b0}};
      ex_lb_q <= 4'd0;
      ex_ub_q <= {CNT_W{1'b0}};
      ex_zero_lo_q <= 1'b0;
      ex_zero_hi_q <= 1'b0;
      ex_fn_q <= 3'd0;
      ex_sew_q <= RGV_SEW_8;
      ex_widen_q <= 1'b0;
      ex_masked_q <= 1'b0;
      ex_shift_q <= {SHIFT_W{1'b0}};
      ex_rob_q <= {ROB_W{1'b0}};
      ex_scalar_q <= {XLEN{1'b0}};
    end else begin
      ex_valid_q <= rd_valid_q & ~rd_drop;
      if (rd_valid_q) begin
        ex_kind_q <= rd_kind_q;
        ex_last_q <= rd_last_q;
        ex_eg_q <= rd_eg_q;
        ex_src_q <= rd_src_q;
        ex_lb_q <= rd_lb_q;
        ex_ub_q <= rd_ub_q;
        ex_zero_lo_q <= rd_zero_lo_q;
        ex_zero_hi_q <= rd_zero_hi_q;
        ex_fn_q <= rd_fn_q;
        ex_sew_q <= rd_sew_q;
        ex_widen_q <= rd_widen_q;
        ex_masked_q <= rd_masked_q;
        ex_shift_q <= rd_shift_q;
        ex_rob_q <= rd_rob_q;
        ex_scalar_q <= rd_scalar_q;
      end
    end
  end

  wire [EG_W-1:0] opd_lo = ex_opd_i[RGV_SLOT_VS2*EG_W+:EG_W];
  wire [EG_W-1:0] opd_hi = ex_opd_i[RGV_SLOT_VS1*EG_W+:EG_W];
  wire ex_mask_load = ex_live & (ex_kind_q == UOP_MASK);
  wire ex_red = ex_live & (ex_kind_q == UOP_RED);
  wire            ex_write = ex_live &
      ((ex_kind_q == UOP_SLIDE) | (ex_kind_q == UOP_RWR) | (ex_kind_q == UOP_MVSX));

  // MASK BUFFER AND ACCUMULATOR
  reg [EG_W-1:0] mask_q;
  reg [XLEN-1:0] acc_q;
  wire [EG_W-1:0] slide_data;
  wire [EG_W-1:0] slide_bmask;
  wire [XLEN-1:0] vs1_elem;
  wire [XLEN-1:0] vs2_elem;
  wire acc_en;
  wire [XLEN-1:0] acc_next;

  always @(posedge clk_i) begin
    if (ex_mask_load) mask_q <= opd_lo;
  end

  // vs1[0] seeds the accumulator when the first source group executes. The
  // previous reduction has read its result by then.
  always @(posedge clk_i) begin
    if (ex_red & (ex_eg_q == {GEG_W{1'b0}})) acc_q <= vs1_elem;
    else if (acc_en) acc_q <= acc_next;
  end

  rgv_rdp_dp u_dp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ex_red_i        (ex_red),
      .ex_fn_i         (ex_fn_q),
      .ex_sew_i        (ex_sew_q),
      .ex_widen_i      (ex_widen_q),
      .ex_eg_i         (ex_eg_q),
      .ex_lb_i         (ex_lb_q),
      .ex_ub_i         (ex_ub_q),
      .ex_masked_i     (ex_masked_q),
      .ex_shift_i      (ex_shift_q),
      .ex_zero_lo_i    (ex_zero_lo_q),
      .ex_zero_hi_i    (ex_zero_hi_q),
      .ex_mask_i       (mask_q),
      .ex_lo_i         (opd_lo),
      .ex_hi_i         (opd_hi),
      .ex_slide_data_o (slide_data),
      .ex_slide_bmask_o(slide_bmask),
      .ex_vs1_o        (vs1_elem),
      .ex_elem_o       (vs2_elem),
      .acc_i           (acc_q),
      .tree_head_o     (tree_head),
      .acc_en_o        (acc_en),
      .acc_o           (acc_next)
  );

  // ELEMENT 0 WRITES
  wire [1:0] elem0_eew = ex_sew_q + {1'b0, ex_widen_q & (ex_kind_q == UOP_RWR)};
  wire [XLEN-1:0] elem0_mask = (elem0_eew == RGV_SEW_8) ? 32'h0000_00ff :
      (elem0_eew == RGV_SEW_16) ? 32'h0000_ffff : 32'hffff_ffff;
  wire [XLEN-1:0] elem0_data = (ex_kind_q == UOP_RWR) ? acc_q : ex_scalar_q;

  reg [EG_W-1:0] wb_data_q;
  reg [EG_W-1:0] wb_bmask_q;

  // element after the destination group, for the stop point
  wire [GEG_W:0] ex_eg_next = {1'b0, ex_eg_q} + {{GEG_W{1'b0}}, 1'b1};
  wire [END_W-1:0] ex_end = {{(END_W - GEG_W - 1) {1'b0}}, ex_eg_next} << (3'd4 - {1'b0, ex_sew_q});

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_bmask_q <= {EG_W{1'b0}};
      wb_rob_q   <= {ROB_W{1'b0}};
      wb_end_q   <= {END_W{1'b0}};
    end else if (flush_i) begin
      wb_valid_q <= 1'b0;
      wb_bmask_q <= {EG_W{1'b0}};
    end else begin
      wb_valid_q <= ex_write;
      if (ex_write) begin
        wb_rob_q <= ex_rob_q;
        wb_end_q <= ex_end;
      end
      if (!ex_write) wb_bmask_q <= {EG_W{1'b0}};
      else if (ex_kind_q == UOP_SLIDE) wb_bmask_q <= slide_bmask;
      else wb_bmask_q <= {{(EG_W - XLEN) {1'b0}}, elem0_mask};
    end
  end

  always @(posedge clk_i) begin
    if (ex_write) begin
      wb_data_q <= (ex_kind_q == UOP_SLIDE) ? slide_data : {{(EG_W - XLEN) {1'b0}}, elem0_data};
    end
  end

  assign wb_data_o   = wb_data_q;
  assign wb_bmask_o  = wb_bmask_q;
  assign sat_valid_o = 1'b0;
  assign sat_rob_o   = {ROB_W{1'b0}};

  // COMPLETION
  // The last micro-op completes in its write-back cycle. An instruction with
  // nothing to do completes in the cycle after dispatch, or one cycle later
  // when that cycle already carries the previous instruction's completion.
  wire             ex_cpl = ex_live & ex_last_q;
  reg              cpl_valid_q;
  reg              cpl_write_q;  // the completion comes with the last write-back
  reg  [ROB_W-1:0] cpl_rob_q;
  reg  [ XLEN-1:0] cpl_data_q;
  reg              held_valid_q;
  reg  [ROB_W-1:0] held_rob_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_write_q <= 1'b0;
      cpl_rob_q <= {ROB_W{1'b0}};
      cpl_data_q <= {XLEN{1'b0}};
      held_valid_q <= 1'b0;
      held_rob_q <= {ROB_W{1'b0}};
    end else if (flush_i) begin
      cpl_valid_q  <= 1'b0;
      cpl_write_q  <= 1'b0;
      held_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= ex_cpl | held_valid_q | ds_idle;
      cpl_write_q <= ex_cpl & ex_write;
      if (ex_cpl) begin
        cpl_rob_q  <= ex_rob_q;
        cpl_data_q <= (ex_kind_q == UOP_MVXS) ? vs2_elem : {XLEN{1'b0}};
      end else if (held_valid_q) begin
        cpl_rob_q  <= held_rob_q;
        cpl_data_q <= {XLEN{1'b0}};
      end else if (ds_idle) begin
        cpl_rob_q  <= ds_rob_i;
        cpl_data_q <= {XLEN{1'b0}};
      end
      if (ex_cpl & held_valid_q) begin
        held_valid_q <= 1'b1;
      end else if (ex_cpl | held_valid_q) begin
        held_valid_q <= ds_idle;
        held_rob_q   <= ds_rob_i;
      end else begin
        held_valid_q <= 1'b0;
      end
    end
  end

  // An instruction with a suppressed write-back never completes, because the trap that
  // follows restarts it from its stop point.
  wire cpl_poisoned = cpl_write_q & (rp_wbkill_i | (stop_frozen & (stop_rob_o == cpl_rob_q)));

  assign cpl_valid_o = cpl_valid_q & ~cpl_poisoned;
  assign cpl_rob_o   = cpl_rob_q;
  assign cpl_data_o  = cpl_data_q;

endmodule
