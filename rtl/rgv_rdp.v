// Raglan-VPU reduction and permute unit: sequencer, pipeline control, mask buffer and accumulator.
`include "rgv_widths.vh"

module rgv_rdp (
    input  wire                       clk_i,
    input  wire                       rst_ni,
    // dispatch
    input  wire                       ds_valid_i,
    output wire                       ex_busy_o,
    output wire                       ex_idle_o,
    input  wire [      `RGV_OP_W-1:0] ds_op_i,
    input  wire                       ds_masked_i,
    input  wire [    `RGV_OPND_W-1:0] ds_opnd_i,
    input  wire                       ds_wide_vs2_i,
    input  wire [     `RGV_REG_W-1:0] ds_vd_i,
    input  wire [     `RGV_REG_W-1:0] ds_vs1_i,
    input  wire [     `RGV_REG_W-1:0] ds_vs2_i,
    input  wire [      `RGV_XLEN-1:0] ds_scalar_i,
    input  wire [     `RGV_SEW_W-1:0] ds_sew_i,
    input  wire [    `RGV_LMUL_W-1:0] ds_lmul_i,
    input  wire [      `RGV_VL_W-1:0] ds_vl_i,
    input  wire [  `RGV_VSTART_W-1:0] ds_vstart_i,
    input  wire [    `RGV_VXRM_W-1:0] ds_vxrm_i,
    input  wire [     `RGV_ROB_W-1:0] ds_rob_i,
    input  wire [     `RGV_CHK_W-1:0] ds_chk_i,
    input  wire [     `RGV_NUNIT-1:0] ds_prod_i,
    // micro-op request
    output wire                       gr_req_o,
    output wire [       `RGV_NRD-1:0] gr_rd_en_o,
    output wire [`RGV_RD_ADDRS_W-1:0] gr_rd_addr_o,
    output wire [       `RGV_NRD-1:0] gr_rd_chk_o,
    output wire                       gr_wr_en_o,
    output wire [     `RGV_EGA_W-1:0] gr_wr_addr_o,
    output wire [     `RGV_ROB_W-1:0] gr_rob_o,
    output wire [     `RGV_NUNIT-1:0] gr_prod_o,
    output wire                       gr_wr_ok_o,
    input  wire                       gr_gnt_i,
    // operands, write-back and completion
    input  wire [   `RGV_OPNDS_W-1:0] ex_opd_i,
    output wire [      `RGV_EG_W-1:0] wb_data_o,
    output wire [      `RGV_EG_W-1:0] wb_bmask_o,
    output wire                       sat_valid_o,
    output wire [     `RGV_ROB_W-1:0] sat_rob_o,
    output wire                       cpl_valid_o,
    output wire [     `RGV_ROB_W-1:0] cpl_rob_o,
    output wire [      `RGV_XLEN-1:0] cpl_data_o,
    // replay, trap and flush
    input  wire                       rp_kill_i,
    input  wire                       rp_squash_i,
    input  wire                       rp_wbkill_i,
    input  wire                       flush_i,
    output wire                       stop_valid_o,
    output wire [     `RGV_ROB_W-1:0] stop_rob_o,
    output wire [  `RGV_VSTART_W-1:0] stop_vstart_o
);

  `include "rgv_defines.vh"

  localparam integer EG_W = RGV_EG_W;
  localparam integer EGA_W = RGV_EGA_W;
  localparam integer REG_W = RGV_REG_W;
  localparam integer ROB_W = RGV_ROB_W;
  localparam integer VL_W = RGV_VL_W;
  localparam integer VSTART_W = RGV_VSTART_W;
  localparam integer XLEN = RGV_XLEN;
  localparam integer NU = RGV_NUNIT;
  localparam integer NRD = RGV_NRD;
  localparam integer GEG_W = RGV_GEG_W;  // element group within an LMUL 8 group
  localparam integer SRC_W = 8;  // signed source element group of a slide
  localparam integer CNT_W = RGV_ECNT_W;  // element count inside a group, 0 to 16
  localparam integer SHIFT_W = RGV_ECNT_W;  // slide shift in bytes, 0 to 16
  localparam integer OFF_W = 10;  // slide offset, saturated
  localparam integer QUOT_W = 8;  // slide offset in element groups
  localparam integer END_W = VSTART_W + 1;  // element after a destination group, up to 512

  // sequencer phases
  localparam [1:0] PH_IDLE = 2'd0;
  localparam [1:0] PH_SETUP = 2'd1;
  localparam [1:0] PH_RUN = 2'd2;
  localparam [1:0] PH_DRAIN = 2'd3;

  // micro-op kinds
  localparam [2:0] UOP_MASK = 3'd0;  // mask-buffer load
  localparam [2:0] UOP_RED = 3'd1;  // reduction source group
  localparam [2:0] UOP_RWR = 3'd2;  // reduction result write
  localparam [2:0] UOP_SLIDE = 3'd3;
  localparam [2:0] UOP_MVXS = 3'd4;
  localparam [2:0] UOP_MVSX = 3'd5;

  // reduction function bits
  localparam integer FN_SIGNED = 0;
  localparam integer FN_MAX = 1;
  localparam integer FN_SUM = 2;

  // The operand form, the vs2 width flag, the rounding mode and operand slot 2
  // carry nothing that this unit needs.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = ^{ds_opnd_i, ds_wide_vs2_i, ds_vxrm_i, ex_opd_i[NRD*EG_W-1:2*EG_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  // DISPATCH DECODE
  // An instruction that reads and writes nothing completes in the cycle after
  // dispatch, so the check is made on the dispatch bus.
  wire ds_red = (ds_op_i <= RGV_RDP_WREDSUM);
  wire ds_vl_zero = (ds_vl_i == {VL_W{1'b0}});
  wire ds_vstart_late = ({1'b0, ds_vstart_i} >= ds_vl_i);
  wire ds_offset_late = (|ds_scalar_i[XLEN-1:OFF_W]) | (ds_scalar_i[OFF_W-1:0] >= ds_vl_i);
  reg  ds_idle_op;

  always @* begin
    case (ds_op_i)
      RGV_RDP_SLIDEUP: ds_idle_op = ds_vstart_late | ds_offset_late;
      RGV_RDP_SLIDEDOWN: ds_idle_op = ds_vstart_late;
      RGV_RDP_MVXS: ds_idle_op = 1'b0;
      RGV_RDP_MVSX: ds_idle_op = ds_vstart_late;
      default: ds_idle_op = ds_red ? ds_vl_zero : 1'b1;
    endcase
  end

  wire                ds_idle = ds_valid_i & ds_idle_op;

  // INSTRUCTION REGISTERS
  reg  [RGV_OP_W-1:0] in_op_q;
  reg                 in_masked_q;
  reg  [   REG_W-1:0] in_vd_q;
  reg  [   REG_W-1:0] in_vs1_q;
  reg  [   REG_W-1:0] in_vs2_q;
  reg  [    XLEN-1:0] in_scalar_q;
  reg  [         1:0] in_sew_q;
  reg  [         1:0] in_lmul_q;
  reg  [VSTART_W-1:0] in_vl_last_q;  // vl - 1
  reg  [VSTART_W-1:0] in_vstart_q;
  reg  [   ROB_W-1:0] in_rob_q;
  reg  [         3:0] in_chk_q;
  reg  [      NU-1:0] in_prod_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_op_q <= {RGV_OP_W{1'b0}};
      in_masked_q <= 1'b0;
      in_vd_q <= {REG_W{1'b0}};
      in_vs1_q <= {REG_W{1'b0}};
      in_vs2_q <= {REG_W{1'b0}};
      in_scalar_q <= {XLEN{1'b0}};
      in_sew_q <= RGV_SEW_8;
      in_lmul_q <= RGV_LMUL_1;
      in_vl_last_q <= {VSTART_W{1'b0}};
      in_vstart_q <= {VSTART_W{1'b0}};
      in_rob_q <= {ROB_W{1'b0}};
      in_chk_q <= 4'd0;
      in_prod_q <= {NU{1'b0}};
    end else if (ds_valid_i) begin
      in_op_q <= ds_op_i;
      in_masked_q <= ds_masked_i;
      in_vd_q <= ds_vd_i;
      in_vs1_q <= ds_vs1_i;
      in_vs2_q <= ds_vs2_i;
      in_scalar_q <= ds_scalar_i;
      in_sew_q <= ds_sew_i;
      in_lmul_q <= ds_lmul_i;
      in_vl_last_q <= ds_vl_i[VSTART_W-1:0] - {{(VSTART_W - 1) {1'b0}}, 1'b1};
      in_vstart_q <= ds_vstart_i;
      in_rob_q <= ds_rob_i;
      in_chk_q <= ds_chk_i;
      in_prod_q <= ds_prod_i;
    end
  end

  // INSTRUCTION DECODE
  // Everything below is a function of the instruction registers and stays
  // constant while the instruction runs.
  wire is_red = (in_op_q <= RGV_RDP_WREDSUM);
  wire is_up = (in_op_q == RGV_RDP_SLIDEUP);
  wire is_down = (in_op_q == RGV_RDP_SLIDEDOWN);
  wire is_slide = is_up | is_down;
  wire is_widen = (in_op_q == RGV_RDP_WREDSUMU) | (in_op_q == RGV_RDP_WREDSUM);
  wire mask_use = in_masked_q & (is_red | is_slide);

  reg [2:0] red_fn;
  always @* begin
    red_fn = 3'd0;
    red_fn[FN_SUM] = (in_op_q == RGV_RDP_REDSUM) | is_widen;
    red_fn[FN_MAX] = (in_op_q == RGV_RDP_REDMAXU) | (in_op_q == RGV_RDP_REDMAX);
    red_fn[FN_SIGNED] = (in_op_q == RGV_RDP_REDSUM) | (in_op_q == RGV_RDP_REDMAX) |
        (in_op_q == RGV_RDP_REDMIN) | (in_op_q == RGV_RDP_WREDSUM);
  end

  reg [2:0] data_kind;
  always @* begin
    if (is_red) data_kind = UOP_RED;
    else if (is_slide) data_kind = UOP_SLIDE;
    else if (in_op_q == RGV_RDP_MVXS) data_kind = UOP_MVXS;
    else data_kind = UOP_MVSX;
  end

  // element groups of the operation
  wire [OFF_W-1:0] offset = (|in_scalar_q[XLEN-1:OFF_W]) ? {OFF_W{1'b1}} : in_scalar_q[OFF_W-1:0];
  wire [OFF_W-1:0] vstart_ext = {1'b0, in_vstart_q};
  // Once an instruction runs, the body starts below vl, so nine bits hold it.
  wire [VSTART_W-1:0] body_start = is_red ? {VSTART_W{1'b0}} :
      (is_up & (offset > vstart_ext)) ? offset[VSTART_W-1:0] : in_vstart_q;

  reg [GEG_W-1:0] first_eg;
  reg [GEG_W-1:0] last_eg;
  reg [3:0] first_lb;
  reg [CNT_W-1:0] last_ub;
  reg [CNT_W-1:0] elems;
  reg [QUOT_W-1:0] quot;
  reg [3:0] shift_down;

  always @* begin
    case (in_sew_q)
      RGV_SEW_8: begin
        first_eg = body_start[8:4];
        last_eg = in_vl_last_q[8:4];
        first_lb = body_start[3:0];
        last_ub = {1'b0, in_vl_last_q[3:0]} + 5'd1;
        elems = 5'd16;
        quot = {2'b0, offset[9:4]};
        shift_down = offset[3:0];
      end
      RGV_SEW_16: begin
        first_eg = body_start[7:3];
        last_eg = in_vl_last_q[7:3];
        first_lb = {1'b0, body_start[2:0]};
        last_ub = {2'b0, in_vl_last_q[2:0]} + 5'd1;
        elems = 5'd8;
        quot = {1'b0, offset[9:3]};
        shift_down = {offset[2:0], 1'b0};
      end
      default: begin
        first_eg = body_start[6:2];
        last_eg = in_vl_last_q[6:2];
        first_lb = {2'b0, body_start[1:0]};
        last_ub = {3'b0, in_vl_last_q[1:0]} + 5'd1;
        elems = 5'd4;
        quot = offset[9:2];
        shift_down = {offset[1:0], 2'b0};
      end
    endcase
  end

  // A slide-down offset of 32 groups or more already reads past every group,
  // so the quotient is clipped there to keep the source index narrow.
  wire [QUOT_W-1:0] quot_down = (quot > 8'd32) ? 8'd32 : quot;
  wire [ SRC_W-1:0] first_src = is_up ? {3'b0, first_eg} - quot - 8'd1 : {3'b0, first_eg} + quot_down;
  wire [SHIFT_W-1:0] slide_shift = is_up ? 5'd16 - {1'b0, shift_down} : {1'b0, shift_down};
  wire [SRC_W-1:0] group_egs = 8'd4 << in_lmul_q;

  // SEQUENCER
  reg [1:0] phase_q;
  reg [GEG_W-1:0] sq_eg_q;
  reg [SRC_W-1:0] sq_src_q;
  reg busy_q;

  // registered request
  reg rq_valid_q;
  reg [2:0] rq_kind_q;
  reg rq_tail_q;
  reg [3:0] rq_lb_q;
  reg [CNT_W-1:0] rq_ub_q;
  reg rq_zero_lo_q;
  reg rq_zero_hi_q;
  reg [NRD-1:0] rq_rd_en_q;
  reg [NRD*EGA_W-1:0] rq_rd_addr_q;
  reg [NRD-1:0] rq_rd_chk_q;
  reg rq_wr_en_q;
  reg [EGA_W-1:0] rq_wr_addr_q;

  wire gnt = rq_valid_q & gr_gnt_i;

  // tokens in the read and execute stages, declared here for the drain check
  wire rd_valid_q;
  wire ex_valid_q;
  wire tree_head;
  wire drained = ~rd_valid_q & ~ex_valid_q & ~tree_head;

  // REWIND
  // Each micro-op carries its kind, destination group and source group, from which
  // the request is rebuilt. A killed micro-op in EX takes the younger one in RD with
  // it. Otherwise a squash of RD rewinds to the micro-op there.
  wire [2:0] rd_kind_q;
  wire [GEG_W-1:0] rd_eg_q;
  wire [SRC_W-1:0] rd_src_q;
  wire [2:0] ex_kind_q;
  wire [GEG_W-1:0] ex_eg_q;
  wire [SRC_W-1:0] ex_src_q;

  wire rewind_ex = rp_kill_i & ex_valid_q;
  wire rewind_rd = ~rewind_ex & rp_squash_i & rd_valid_q;
  wire rewind = rewind_ex | rewind_rd;
  wire rd_drop = rp_squash_i | rewind_ex | flush_i;
  wire ex_live = ex_valid_q & ~rp_kill_i & ~flush_i;

  // next micro-op
  reg [1:0] phase_d;
  reg load;
  reg nx_valid;
  reg [2:0] nx_kind;
  reg [GEG_W-1:0] nx_eg;
  reg [SRC_W-1:0] nx_src;

  // A mask load goes ahead of the first group and of every group that starts
  // a new 128-element window of v0.
  reg window_start;
  wire [GEG_W-1:0] eg_next = sq_eg_q + 5'd1;

  always @* begin
    case (in_sew_q)
      RGV_SEW_8: window_start = (eg_next[2:0] == 3'd0);
      RGV_SEW_16: window_start = (eg_next[3:0] == 4'd0);
      default: window_start = (eg_next == 5'd0);
    endcase
  end

  always @* begin
    phase_d = phase_q;
    load = 1'b0;
    nx_valid = 1'b0;
    nx_kind = rq_kind_q;
    nx_eg = sq_eg_q;
    nx_src = sq_src_q;
    if (flush_i) begin
      load = 1'b1;
      phase_d = PH_IDLE;
    end else if (rewind) begin
      load = 1'b1;
      nx_valid = 1'b1;
      nx_kind = rewind_ex ? ex_kind_q : rd_kind_q;
      nx_eg = rewind_ex ? ex_eg_q : rd_eg_q;
      nx_src = rewind_ex ? ex_src_q : rd_src_q;
      phase_d = PH_RUN;
    end else begin
      case (phase_q)
        PH_IDLE: begin
          if (ds_valid_i & ~ds_idle_op) phase_d = PH_SETUP;
        end
        PH_SETUP: begin
          load = 1'b1;
          nx_valid = 1'b1;
          nx_kind = mask_use ? UOP_MASK : data_kind;
          nx_eg = first_eg;
          nx_src = first_src;
          phase_d = PH_RUN;
        end
        PH_RUN: begin
          if (gnt) begin
            load = 1'b1;
            if (rq_kind_q == UOP_MASK) begin
              nx_valid = 1'b1;
              nx_kind  = data_kind;
            end else if (rq_tail_q) begin
              phase_d = (rq_kind_q == UOP_RED) ? PH_DRAIN : PH_IDLE;
            end else begin
              nx_valid = 1'b1;
              nx_eg = eg_next;
              nx_src = sq_src_q + 8'd1;
              nx_kind = (mask_use & window_start) ? UOP_MASK : data_kind;
            end
          end
        end
        default: begin
          // The result write waits until the last source group has reached
          // the accumulator stage.
          if (drained) begin
            load = 1'b1;
            nx_valid = 1'b1;
            nx_kind = UOP_RWR;
            nx_eg = {GEG_W{1'b0}};
            phase_d = PH_RUN;
          end
        end
      endcase
    end
  end

  // micro-op fields
  wire [SRC_W-1:0] nx_src_hi = nx_src + 8'd1;
  wire             lo_in_group = ~nx_src[SRC_W-1] & (nx_src < group_egs);
  wire             hi_in_group = ~nx_src_hi[SRC_W-1] & (nx_src_hi < group_egs);

  // With an offset of whole element groups one source group fills the
  // destination, so the other one is not read.
  wire             aligned = (shift_down == 4'd0);
  wire             lo_read = lo_in_group & ~(is_up & aligned);
  wire             hi_read = hi_in_group & ~(is_down & aligned);
  wire [EGA_W-1:0] vs2_base = {in_vs2_q, 2'd0};
  wire [EGA_W-1:0] vd_base = {in_vd_q, 2'd0};
  wire [EGA_W-1:0] vs1_base = {in_vs1_q, 2'd0};
  wire             nx_last_eg = (nx_eg == last_eg);

  reg  [EGA_W-1:0] mask_addr;
  always @* begin
    case (in_sew_q)
      RGV_SEW_8: mask_addr = {5'd0, nx_eg[4:3]};
      RGV_SEW_16: mask_addr = {6'd0, nx_eg[4]};
      default: mask_addr = {EGA_W{1'b0}};
    endcase
  end

  reg [      NRD-1:0] nx_rd_en;
  reg [NRD*EGA_W-1:0] nx_rd_addr;
  reg [      NRD-1:0] nx_rd_chk;
  reg                 nx_wr_en;
  reg [    EGA_W-1:0] nx_wr_addr;
  reg                 nx_tail;

  always @* begin
    nx_rd_en = {NRD{1'b0}};
    nx_rd_addr = {NRD * EGA_W{1'b0}};
    nx_rd_chk = {NRD{1'b0}};
    nx_wr_en = 1'b0;
    nx_wr_addr = {EGA_W{1'b0}};
    nx_tail = 1'b1;
    case (nx_kind)
      UOP_MASK: begin
        nx_rd_en[RGV_SLOT_VS2] = 1'b1;
        nx_rd_addr[RGV_SLOT_VS2*EGA_W+:EGA_W] = mask_addr;
        nx_rd_chk[RGV_SLOT_VS2] = in_chk_q[RGV_CHK_V0];
        nx_tail = 1'b0;
      end
      UOP_RED: begin
        nx_rd_en[RGV_SLOT_VS2] = 1'b1;
        nx_rd_addr[RGV_SLOT_VS2*EGA_W+:EGA_W] = vs2_base + {2'd0, nx_eg};
        nx_rd_chk[RGV_SLOT_VS2] = in_chk_q[RGV_CHK_VS2];
        nx_rd_en[RGV_SLOT_VS1] = (nx_eg == {GEG_W{1'b0}});
        nx_rd_addr[RGV_SLOT_VS1*EGA_W+:EGA_W] = vs1_base;
        nx_rd_chk[RGV_SLOT_VS1] = in_chk_q[RGV_CHK_VS1];
        nx_tail = nx_last_eg;
      end
      UOP_SLIDE: begin
        // Destination groups go in increasing order and a slide-down reads
        // groups at or above its own destination, so with vd equal to vs2 no
        // read ever targets a group whose write from this unit is in flight.
        nx_rd_en[RGV_SLOT_VS2] = lo_read;
        nx_rd_addr[RGV_SLOT_VS2*EGA_W+:EGA_W] = vs2_base + nx_src[EGA_W-1:0];
        nx_rd_chk[RGV_SLOT_VS2] = in_chk_q[RGV_CHK_VS2];
        nx_rd_en[RGV_SLOT_VS1] = hi_read;
        nx_rd_addr[RGV_SLOT_VS1*EGA_W+:EGA_W] = vs2_base + nx_src_hi[EGA_W-1:0];
        nx_rd_chk[RGV_SLOT_VS1] = in_chk_q[RGV_CHK_VS2];
        nx_wr_en = 1'b1;
        nx_wr_addr = vd_base + {2'd0, nx_eg};
        nx_tail = nx_last_eg;
      end
      UOP_MVXS: begin
        nx_rd_en[RGV_SLOT_VS2] = 1'b1;
        nx_rd_addr[RGV_SLOT_VS2*EGA_W+:EGA_W] = vs2_base;
        nx_rd_chk[RGV_SLOT_VS2] = in_chk_q[RGV_CHK_VS2];
      end
      default: begin
        nx_wr_en   = 1'b1;
        nx_wr_addr = vd_base;
      end
    endcase
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_IDLE;
      busy_q <= 1'b0;
      sq_eg_q <= {GEG_W{1'b0}};
      sq_src_q <= {SRC_W{1'b0}};
      rq_valid_q <= 1'b0;
      rq_kind_q <= UOP_MASK;
      rq_tail_q <= 1'b0;
      rq_lb_q <= 4'd0;
      rq_ub_q <= {CNT_W{1'b0}};
      rq_zero_lo_q <= 1'b0;
      rq_zero_hi_q <= 1'b0;
      rq_rd_en_q <= {NRD{1'b0}};
      rq_rd_addr_q <= {NRD * EGA_W{1'b0}};
      rq_rd_chk_q <= {NRD{1'b0}};
      rq_wr_en_q <= 1'b0;
      rq_wr_addr_q <= {EGA_W{1'b0}};
    end else begin
      phase_q <= phase_d;
      // busy until the last micro-op has left EX
      busy_q  <= ~flush_i & (ds_valid_i | (phase_d != PH_IDLE) | gnt | (rd_valid_q & ~rd_drop));
      if (load) begin
        sq_eg_q <= nx_eg;
        sq_src_q <= nx_src;
        rq_valid_q <= nx_valid;
        rq_kind_q <= nx_kind;
        rq_tail_q <= nx_tail;
        rq_lb_q <= (nx_eg == first_eg) ? first_lb : 4'd0;
        rq_ub_q <= nx_last_eg ? last_ub : elems;
        rq_zero_lo_q <= ~lo_read;
        rq_zero_hi_q <= ~hi_read;
        rq_rd_en_q <= nx_valid ? nx_rd_en : {NRD{1'b0}};
        rq_rd_addr_q <= nx_rd_addr;
        rq_rd_chk_q <= nx_rd_chk;
        rq_wr_en_q <= nx_valid & nx_wr_en;
        rq_wr_addr_q <= nx_wr_addr;
      end
    end
  end

  assign ex_busy_o = busy_q;
  assign gr_req_o = rq_valid_q;
  assign gr_rd_en_o = rq_rd_en_q;
  assign gr_rd_addr_o = rq_rd_addr_q;
  assign gr_rd_chk_o = rq_rd_chk_q;
  assign gr_wr_en_o = rq_wr_en_q;
  assign gr_wr_addr_o = rq_wr_addr_q;
  assign gr_rob_o = in_rob_q;
  assign gr_prod_o = in_prod_q;

  wire stop_frozen;
  wire [END_W-1:0] wb_end_q;
  wire [ROB_W-1:0] wb_rob_q;
  wire wb_valid_q;

  rgv_rdp_pipe u_pipe (
      .clk_i(clk_i),
      .ds_idle(ds_idle),
      .ds_rob_i(ds_rob_i),
      .ex_live(ex_live),
      .ex_opd_i(ex_opd_i[2*EG_W-1:0]),
      .flush_i(flush_i),
      .gnt(gnt),
      .in_rob_q(in_rob_q),
      .in_scalar_q(in_scalar_q),
      .in_sew_q(in_sew_q),
      .is_widen(is_widen),
      .mask_use(mask_use),
      .rd_drop(rd_drop),
      .red_fn(red_fn),
      .rewind(rewind),
      .rp_wbkill_i(rp_wbkill_i),
      .rq_kind_q(rq_kind_q),
      .rq_lb_q(rq_lb_q),
      .rq_tail_q(rq_tail_q),
      .rq_ub_q(rq_ub_q),
      .rq_zero_hi_q(rq_zero_hi_q),
      .rq_zero_lo_q(rq_zero_lo_q),
      .rst_ni(rst_ni),
      .slide_shift(slide_shift),
      .sq_eg_q(sq_eg_q),
      .sq_src_q(sq_src_q),
      .stop_frozen(stop_frozen),
      .stop_rob_o(stop_rob_o),
      .cpl_data_o(cpl_data_o),
      .cpl_rob_o(cpl_rob_o),
      .cpl_valid_o(cpl_valid_o),
      .ex_eg_q(ex_eg_q),
      .ex_kind_q(ex_kind_q),
      .ex_src_q(ex_src_q),
      .ex_valid_q(ex_valid_q),
      .rd_eg_q(rd_eg_q),
      .rd_kind_q(rd_kind_q),
      .rd_src_q(rd_src_q),
      .rd_valid_q(rd_valid_q),
      .sat_rob_o(sat_rob_o),
      .sat_valid_o(sat_valid_o),
      .tree_head(tree_head),
      .wb_bmask_o(wb_bmask_o),
      .wb_data_o(wb_data_o),
      .wb_end_q(wb_end_q),
      .wb_rob_q(wb_rob_q),
      .wb_valid_q(wb_valid_q)
  );
  // STOP POINT
  // A reduction restarts from element 0. A slide-up whose offset lies past vstart
  // writes nothing below the element group of the offset, so its stop point starts there.
  wire [OFF_W-1:0] ds_offset = (|ds_scalar_i[XLEN-1:OFF_W]) ? {OFF_W{1'b1}} : ds_scalar_i[OFF_W-1:0];
  wire [OFF_W-1:0] ds_offset_eg = ds_offset >> (3'd4 - {1'b0, ds_sew_i});
  wire [OFF_W-1:0] ds_offset_floor = ds_offset_eg << (3'd4 - {1'b0, ds_sew_i});
  wire ds_stop_late = (ds_op_i == RGV_RDP_SLIDEUP) && (ds_offset_floor > {1'b0, ds_vstart_i});
  wire [VSTART_W-1:0] ds_stop_start = ds_stop_late ? ds_offset_floor[VSTART_W-1:0] : ds_vstart_i;
  wire [VSTART_W-1:0] first_floor = {first_eg, 4'd0} >> in_sew_q;
  wire [VSTART_W-1:0] held_stop_start = (first_floor > in_vstart_q) ? first_floor : in_vstart_q;

  rgv_stop u_stop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .ds_valid_i   (ds_valid_i),
      .ds_work_i    (!ds_idle_op),
      .ds_rob_i     (ds_rob_i),
      .ds_vstart_i  (ds_stop_start),
      .ds_zero_i    (ds_red),
      .held_rob_i   (in_rob_q),
      .held_vstart_i(held_stop_start),
      .held_zero_i  (is_red),
      .wb_valid_i   (wb_valid_q),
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

  // The unit holds one instruction at a time and never receives a WAR record.
  assign ex_idle_o  = !ex_busy_o;
  assign gr_wr_ok_o = 1'b1;

endmodule
