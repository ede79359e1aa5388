// Two-context control of an aligned unit: contexts, sequencer, rewind, completion, stop point and WAR gate.
`include "rgv_widths.vh"

module rgv_context #(
    parameter integer UNIT     = 0,
    parameter integer CTX_W    = 1,
    parameter integer ROB_LO   = 0,
    parameter integer ZERO_BIT = 0,
    parameter integer END_W    = `RGV_VSTART_W + 1  // element after a destination group, up to 512
) (
    input wire clk_i,
    input wire rst_ni,
    input wire flush_i,
    // dispatch into the free context
    input wire ds_valid_i,
    input wire [CTX_W-1:0] ds_ctx_i,
    input wire ds_work_i,  // the instruction has micro-ops
    input wire ds_single_i,  // its first micro-op is its last
    input wire ds_write_i,  // its first micro-op writes
    input wire [`RGV_ROB_W-1:0] ds_rob_i,
    input wire [`RGV_VSTART_W-1:0] ds_vstart_i,
    input wire [`RGV_NAL-1:0] ds_war_valid_i,
    input wire [`RGV_NAL*`RGV_ROB_W-1:0] ds_war_rob_i,
    input wire ds_first_hold_i,
    output wire ex_busy_o,
    output wire ex_idle_o,
    output wire take_ctx_o,
    // sequenced and younger contexts
    output wire seq_valid_o,
    output wire seq_ctx_o,
    output wire [CTX_W-1:0] seq_fields_o,
    output wire [CTX_W-1:0] young_fields_o,
    input wire [`RGV_GEG_W-1:0] seq_pos_i,
    input wire seq_last_i,  // the micro-op on offer is the instruction's last
    input wire seq_write_i,  // the micro-op on offer writes
    // request and grant
    output wire gr_req_o,
    output wire gr_first_o,
    output wire gr_wr_ok_o,
    input wire gr_gnt_i,
    output wire first_grant_o,
    output wire seq_grant_o,
    output wire last_grant_o,
    output wire young_start_o,
    // rewind
    input wire rd_uop_i,
    input wire rd_ctx_i,
    input wire ex_uop_i,
    input wire ex_ctx_i,
    input wire rp_kill_i,
    input wire rp_squash_i,
    output wire rewind_o,
    output wire rewind_ex_o,
    output wire [CTX_W-1:0] back_fields_o,
    // write-back and completion
    input wire wb_write_i,
    input wire wb_last_i,
    input wire wb_ctx_i,
    input wire [`RGV_ROB_W-1:0] wb_rob_i,
    input wire [END_W-1:0] wb_end_i,
    input wire rp_wbkill_i,
    output wire cpl_valid_o,
    output wire [`RGV_ROB_W-1:0] cpl_rob_o,
    // completions of every unit and positions of the aligned units
    input wire [`RGV_NUNIT-1:0] cpl_valid_i,
    input wire [`RGV_NUNIT*`RGV_ROB_W-1:0] cpl_rob_i,
    output wire ex_pub_valid_o,
    output wire [`RGV_ROB_W-1:0] ex_pub_rob_o,
    output wire [`RGV_POS_W-1:0] ex_pub_pos_o,
    output wire ex_pub_done_valid_o,
    output wire [`RGV_ROB_W-1:0] ex_pub_done_rob_o,
    input wire [`RGV_NAL-1:0] ex_pub_valid_i,
    input wire [`RGV_NAL*`RGV_ROB_W-1:0] ex_pub_rob_i,
    input wire [`RGV_NAL*`RGV_POS_W-1:0] ex_pub_pos_i,
    input wire [`RGV_NAL-1:0] ex_pub_done_valid_i,
    input wire [`RGV_NAL*`RGV_ROB_W-1:0] ex_pub_done_rob_i,
    // stop point
    output wire stop_valid_o,
    output wire [`RGV_ROB_W-1:0] stop_rob_o,
    output wire [`RGV_VSTART_W-1:0] stop_vstart_o
);

  `include "rgv_defines.vh"

  localparam integer IDX_W = RGV_GEG_W;  // element group index within a register group
  localparam integer POS_W = IDX_W + 1;  // published position, 0 to 32

  // CONTEXTS
  // Each context holds one instruction with its fields, ROB index and the request
  // fields of its first micro-op, which a younger instruction restarts from after a
  // rewind into the older one.
  reg [1:0] ctx_valid_q;
  reg [2*CTX_W-1:0] ctx_q;
  reg old_q;  // context of the older instruction
  wire ctx_both = &ctx_valid_q;
  wire take_ctx = ctx_valid_q[old_q] ? !old_q : old_q;

  // SEQUENCER STATE
  reg seq_valid_q;  // the sequenced context has micro-ops left to grant
  reg seq_ctx_q;
  wire young_ctx = !seq_ctx_q;

  wire [CTX_W-1:0] seq_fields = seq_ctx_q ? ctx_q[2*CTX_W-1:CTX_W] : ctx_q[CTX_W-1:0];
  wire [RGV_ROB_W-1:0] seq_rob = seq_fields[ROB_LO+:RGV_ROB_W];

  // younger context
  wire [CTX_W-1:0] young_fields = young_ctx ? ctx_q[2*CTX_W-1:CTX_W] : ctx_q[CTX_W-1:0];
  wire young_zero = young_fields[ZERO_BIT];

  // older context
  wire [CTX_W-1:0] old_fields = old_q ? ctx_q[2*CTX_W-1:CTX_W] : ctx_q[CTX_W-1:0];
  wire [RGV_ROB_W-1:0] old_rob = old_fields[ROB_LO+:RGV_ROB_W];
  wire old_zero = old_fields[ZERO_BIT];

  assign take_ctx_o = take_ctx;
  assign seq_valid_o = seq_valid_q;
  assign seq_ctx_o = seq_ctx_q;
  assign seq_fields_o = seq_fields;
  assign young_fields_o = young_fields;

  // REQUEST
  // The staged first micro-op is on offer while the unit can take an instruction. The
  // arbiter grants it only with this unit's dispatch valid, which keeps ds_valid_i off
  // the request.
  wire busy = seq_valid_q || ctx_both;
  wire first_ready = !busy && ds_work_i;
  wire first_req = first_ready && ds_valid_i;
  wire war_ok;

  assign gr_req_o   = seq_valid_q || first_ready;
  assign gr_first_o = !busy;
  assign ex_busy_o  = busy;
  assign ex_idle_o  = !(|ctx_valid_q);

  // A first micro-op held by a WAR record is requested again from the next cycle, from
  // the sequencer and behind the records of its context.
  assign gr_wr_ok_o = seq_valid_q ? (!seq_write_i || war_ok) : (!ds_write_i || !ds_first_hold_i);

  wire seq_grant = seq_valid_q && gr_gnt_i;
  wire first_grant = first_req && gr_gnt_i;
  wire last_grant = seq_grant && seq_last_i;

  // After a rewind into the older context, its last grant hands over to the younger one.
  wire young_start = last_grant && (seq_ctx_q == old_q) && ctx_valid_q[young_ctx];

  assign first_grant_o = first_grant;
  assign seq_grant_o = seq_grant;
  assign last_grant_o = last_grant;
  assign young_start_o = young_start;

  // PUBLISHED POSITION
  assign ex_pub_valid_o = ctx_valid_q[seq_ctx_q];
  assign ex_pub_rob_o = seq_rob;
  assign ex_pub_pos_o = seq_valid_q ? {1'b0, seq_pos_i} : RGV_GROUP_EGS[POS_W-1:0];
  assign ex_pub_done_valid_o = ctx_both && (seq_ctx_q != old_q);
  assign ex_pub_done_rob_o = old_rob;

  // WAR RECORDS
  rgv_war #(
      .UNIT(UNIT)
  ) u_war (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .ds_valid_i         (ds_valid_i),
      .take_ctx_i         (take_ctx),
      .ds_war_valid_i     (ds_war_valid_i),
      .ds_war_rob_i       (ds_war_rob_i),
      .cpl_valid_i        (cpl_valid_i),
      .cpl_rob_i          (cpl_rob_i),
      .ex_pub_valid_i     (ex_pub_valid_i),
      .ex_pub_rob_i       (ex_pub_rob_i),
      .ex_pub_pos_i       (ex_pub_pos_i),
      .ex_pub_done_valid_i(ex_pub_done_valid_i),
      .ex_pub_done_rob_i  (ex_pub_done_rob_i),
      .seq_ctx_i          (seq_ctx_q),
      .seq_pos_i          (seq_pos_i),
      .seq_ok_o           (war_ok)
  );

  // REWIND
  // A killed micro-op in EX takes the younger one in RD with it. Otherwise a squash
  // of RD rewinds to the micro-op there, and one in EX finishes normally.
  wire rewind_ex = rp_kill_i && ex_uop_i;
  wire rewind_rd = !rewind_ex && rp_squash_i && rd_uop_i;
  wire rewind = rewind_ex || rewind_rd;
  wire back_ctx = rewind_ex ? ex_ctx_i : rd_ctx_i;

  assign rewind_o = rewind;
  assign rewind_ex_o = rewind_ex;
  assign back_fields_o = back_ctx ? ctx_q[2*CTX_W-1:CTX_W] : ctx_q[CTX_W-1:0];

  // COMPLETION
  // Completions leave in program order, so only the older context completes. One with
  // nothing to write completes once it is the older one and no write-back completes. After
  // a suppressed write-back nothing completes, because the trap that follows flushes the
  // unit and restarts the instruction from its stop point.
  wire [1:0] stop_frozen;
  wire wb_poisoned = rp_wbkill_i || (|stop_frozen);
  wire zero_cpl = ctx_valid_q[old_q] && old_zero && !wb_last_i && !(|stop_frozen);
  wire cpl_ctx = wb_last_i ? wb_ctx_i : old_q;

  assign cpl_valid_o = wb_last_i ? !wb_poisoned : zero_cpl;
  assign cpl_rob_o   = wb_last_i ? wb_rob_i : old_rob;

  // SEQUENCER
  // A context is kept until its last write-back, so a rewind always targets an
  // instruction the unit holds and a suppressed write-back finds it.
  integer c;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= 2'b00;
      ctx_q       <= {2 * CTX_W{1'b0}};
      old_q       <= 1'b0;
      seq_valid_q <= 1'b0;
      seq_ctx_q   <= 1'b0;
    end else if (flush_i) begin
      ctx_valid_q <= 2'b00;
      seq_valid_q <= 1'b0;
    end else begin
      for (c = 0; c < 2; c = c + 1) begin
        if (ds_valid_i && (take_ctx == c[0])) begin
          ctx_valid_q[c] <= 1'b1;
          ctx_q[c*CTX_W+:CTX_W] <= ds_ctx_i;
        end else if (cpl_valid_o && (cpl_ctx == c[0])) begin
          ctx_valid_q[c] <= 1'b0;
        end
      end
      if (cpl_valid_o) old_q <= !cpl_ctx;

      if (rewind) begin
        seq_valid_q <= 1'b1;
        seq_ctx_q   <= back_ctx;
      end else if (ds_valid_i) begin
        seq_valid_q <= ds_work_i && !(first_grant && ds_single_i);
        seq_ctx_q   <= take_ctx;
      end else if (young_start) begin
        seq_valid_q <= !young_zero;
        seq_ctx_q   <= young_ctx;
      end else if (last_grant) begin
        seq_valid_q <= 1'b0;
      end
    end
  end

  // STOP POINT
  // One tracker per context. The older context is reported while it has writes left.
  wire [1:0] stop_valid;
  wire [2*RGV_ROB_W-1:0] stop_rob;
  wire [2*RGV_VSTART_W-1:0] stop_vstart;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_stop
      rgv_stop u_stop (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .flush_i      (flush_i),
          .ds_valid_i   (ds_valid_i && (take_ctx == g)),
          .ds_work_i    (ds_work_i),
          .ds_rob_i     (ds_rob_i),
          .ds_vstart_i  (ds_vstart_i),
          .ds_zero_i    (1'b0),
          .held_rob_i   ({RGV_ROB_W{1'b0}}),
          .held_vstart_i({RGV_VSTART_W{1'b0}}),
          .held_zero_i  (1'b0),
          .wb_valid_i   (wb_write_i && (wb_ctx_i == g)),
          .wb_rob_i     (wb_rob_i),
          .wb_end_i     (wb_end_i),
          .wbkill_i     (rp_wbkill_i),
          .cpl_valid_i  (cpl_valid_o && (cpl_ctx == g)),
          .cpl_rob_i    (cpl_rob_o),
          .stop_valid_o (stop_valid[g]),
          .stop_rob_o   (stop_rob[g*RGV_ROB_W+:RGV_ROB_W]),
          .stop_vstart_o(stop_vstart[g*RGV_VSTART_W+:RGV_VSTART_W]),
          .stop_frozen_o(stop_frozen[g])
      );
    end
  endgenerate

  wire stop_ctx = stop_valid[old_q] ? old_q : !old_q;

  assign stop_valid_o = |stop_valid;
  assign stop_rob_o = stop_ctx ? stop_rob[2*RGV_ROB_W-1:RGV_ROB_W] : stop_rob[RGV_ROB_W-1:0];
  assign stop_vstart_o = stop_ctx ? stop_vstart[2*RGV_VSTART_W-1:RGV_VSTART_W] : stop_vstart[RGV_VSTART_W-1:0];

endmodule
