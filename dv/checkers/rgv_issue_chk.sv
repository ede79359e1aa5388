module rgv_issue_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        issue_valid_i,
    input logic        issue_ready_o,
    input logic [31:0] issue_insn_i,
    input logic [31:0] issue_rs1_i,
    input logic [31:0] issue_rs2_i,
    input logic [ 2:0] issue_tag_i,
    input logic [ 4:0] ds_valid_o,
    input logic [ 4:0] ex_busy_i,
    input logic        alloc_valid_o,
    input logic [ 2:0] alloc_unit_o,
    input logic        alloc_done_o,
    input logic        alloc_trap_o,
    input logic [ 4:0] alloc_cause_o,
    input logic        rob_full_i,
    input logic        rob_empty_i,
    input logic        sb_ds_valid_o,
    input logic [31:0] sb_ds_regs_o,
    input logic [127:0] sb_ds_clr_o,
    input logic        cmt_trap_i,
    input logic        cmt_restore_i,
    input logic        cmt_err_i,
    input logic        flush_i,
    input logic        vrf_clear_busy_i,
    input logic        cmt_fault_held_i,
    input logic [ 2:0] ds_war_valid_o,
    input logic        ds_first_hold_o,
    input logic        iq_busy_o
);

`include "rgv_defines.vh"

  // OCCUPANCY AND STOP MODEL
  // held counts instructions accepted and not yet allocated, which sit in the
  // queue or the dispatch register.
  int unsigned held;
  logic        stopped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held    <= 0;
      stopped <= 1'b0;
    end else begin
      if (flush_i) begin
        held <= 0;
      end else begin
        held <= held + int'(issue_valid_i && issue_ready_o) - int'(alloc_valid_o);
      end
      if (flush_i) begin
        stopped <= 1'b0;
      end else if (alloc_valid_o && (alloc_trap_o || cmt_err_i)) begin
        stopped <= 1'b1;
      end
    end
  end

  // ISSUE HANDSHAKE
  // The reset is sampled on the clock here on purpose, to see the ready output during reset.
  /* verilator lint_off SYNCASYNCNET */
  ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !issue_ready_o);
  /* verilator lint_on SYNCASYNCNET */

  ready_low_while_clearing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vrf_clear_busy_i |-> !issue_ready_o);

  ready_low_in_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmt_restore_i |-> !issue_ready_o);

  // the scalar core withdraws its offer when it sees a trap
  offer_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i && !issue_ready_o && !cmt_trap_i && !cmt_restore_i |=>
      issue_valid_i && $stable(issue_insn_i) && $stable(issue_rs1_i) &&
      $stable(issue_rs2_i) && $stable(issue_tag_i));

  // QUEUE
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held <= RGV_IQ_DEPTH + 1);

  no_accept_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held == RGV_IQ_DEPTH + 1 |-> !issue_ready_o);

  no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_o |-> held != 0);

  busy_matches_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iq_busy_o == (held != 0));

  // DISPATCH AND ALLOCATION
  dispatch_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ds_valid_o));

  dispatch_to_idle_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ds_valid_o & ex_busy_i) == '0);

  no_dispatch_behind_held_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmt_fault_held_i |-> ds_valid_o == '0);

  // a record never names the receiving unit, and a first-micro-op hold needs a record
  records_name_other_units :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ds_valid_o[2:0] & ds_war_valid_o) == '0);

  first_hold_needs_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ds_valid_o != '0 && ds_first_hold_o |-> ds_war_valid_o != '0);

  dispatch_allocates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ds_valid_o != '0 |-> alloc_valid_o && !alloc_done_o && ds_valid_o[alloc_unit_o]);

  pending_entry_has_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_o && !alloc_done_o |-> ds_valid_o != '0);

  alloc_needs_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_o |-> !rob_full_i);

  no_alloc_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i || cmt_restore_i |-> !alloc_valid_o);

  no_alloc_behind_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmt_err_i && !rob_empty_i |-> !alloc_valid_o);

  held_error_allocates_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmt_err_i && alloc_valid_o |->
      alloc_done_o && !alloc_trap_o && ds_valid_o == '0 && alloc_unit_o == RGV_UNIT_NONE[2:0]);

  stop_behind_illegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stopped |-> !alloc_valid_o);

  trap_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_o && alloc_trap_o |->
      alloc_done_o && alloc_cause_o == RGV_CAUSE_ILLEGAL && alloc_unit_o == RGV_UNIT_NONE[2:0]);

  // an illegal instruction reaches no unit and reserves no register
  trap_dispatches_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_o && alloc_trap_o |-> ds_valid_o == '0 && !sb_ds_valid_o);

  scoreboard_with_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_ds_valid_o |-> ds_valid_o != '0);

  // a register takes the writer tag exactly when one of its EGs will be written
  logic [31:0] clr_regs;
  always_comb begin
    for (int r = 0; r < 32; r++) clr_regs[r] = |sb_ds_clr_o[4*r+:4];
  end

  scoreboard_regs_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_ds_valid_o |-> sb_ds_regs_o == clr_regs);

endmodule

bind rgv_issue rgv_issue_chk u_issue_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .issue_valid_i   (issue_valid_i),
    .issue_ready_o   (issue_ready_o),
    .issue_insn_i    (issue_insn_i),
    .issue_rs1_i     (issue_rs1_i),
    .issue_rs2_i     (issue_rs2_i),
    .issue_tag_i     (issue_tag_i),
    .ds_valid_o      (ds_valid_o),
    .ex_busy_i       (ex_busy_i),
    .alloc_valid_o   (alloc_valid_o),
    .alloc_unit_o    (alloc_unit_o),
    .alloc_done_o    (alloc_done_o),
    .alloc_trap_o    (alloc_trap_o),
    .alloc_cause_o   (alloc_cause_o),
    .rob_full_i      (rob_full_i),
    .rob_empty_i     (rob_empty_i),
    .sb_ds_valid_o   (sb_ds_valid_o),
    .sb_ds_regs_o    (sb_ds_regs_o),
    .sb_ds_clr_o     (sb_ds_clr_o),
    .cmt_trap_i      (cmt_trap_i),
    .cmt_restore_i   (cmt_restore_i),
    .cmt_err_i       (cmt_err_i),
    .flush_i         (flush_i),
    .vrf_clear_busy_i(vrf_clear_busy_i),
    .cmt_fault_held_i(cmt_fault_held_i),
    .ds_war_valid_o  (ds_war_valid_o),
    .ds_first_hold_o (ds_first_hold_o),
    .iq_busy_o       (iq_busy_o)
);
