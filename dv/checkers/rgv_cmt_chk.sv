// The assertions sample the reset that the design uses asynchronously.
/* verilator lint_off SYNCASYNCNET */
module rgv_cmt_chk #(
    parameter int DEPTH = 8,
    parameter int PTR_W = 4,
    parameter int NU = 5,
    parameter int NWR = 2
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               alloc_valid_i,
    input logic [        2:0] alloc_tag_i,
    input logic               rob_full_o,
    input logic               rob_empty_o,
    input logic               resp_valid_o,
    input logic               resp_ready_i,
    input logic [        2:0] resp_tag_o,
    input logic               resp_trap_o,
    input logic [       31:0] resp_data_o,
    input logic [        4:0] resp_cause_o,
    input logic [        8:0] resp_vstart_o,
    input logic               cmt_valid_o,
    input logic               cmt_trap_o,
    input logic               cmt_restore_o,
    input logic               cmt_err_o,
    input logic               flush_o,
    input logic               trap_hold_o,
    input logic               err_valid_i,
    input logic               sb_fault_i,
    input logic               vrf_idle_i,
    input logic [     NU-1:0] stop_valid_i,
    input logic [   NU*3-1:0] stop_rob_i,
    input logic [     NU-1:0] cpl_valid_i,
    input logic [   NU*3-1:0] cpl_rob_i,
    input logic [    NWR-1:0] wr_valid_i,
    input logic [    NWR-1:0] ul_restore_o,
    input logic [  NWR*7-1:0] ul_restore_addr_o,
    input logic               busy_o,
    input logic [  PTR_W-1:0] head_q,
    input logic [  PTR_W-1:0] tail_q,
    input logic [  DEPTH-1:0] done_q,
    input logic [  DEPTH-1:0] trap_q,
    input logic [DEPTH*3-1:0] unit_q
);

  logic [PTR_W-1:0] count;
  logic [     49:0] payload;
  logic [      2:0] head;
  logic [      2:0] head_unit;
  logic             head_settled;
  logic             head_open;
  assign count   = tail_q - head_q;
  assign payload = {resp_tag_o, resp_trap_o, resp_data_o, resp_cause_o, resp_vstart_o};
  assign head    = head_q[PTR_W-2:0];
  assign head_unit = unit_q[head*3+:3];
  assign head_open = count != '0 && !done_q[head];

  // the head's unit holds it with writes left, and it does not complete now
  always_comb begin
    head_settled = 1'b0;
    for (int u = 0; u < NU; u++) begin
      if (head_unit == 3'(u)) begin
        head_settled = stop_valid_i[u] && stop_rob_i[u*3+:3] == head &&
                       !(cpl_valid_i[u] && cpl_rob_i[u*3+:3] == head);
      end
    end
  end

  // RESPONSE HANDSHAKE
  a_resp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_valid_o && !resp_ready_i |=> resp_valid_o)
  else $error("response withdrawn before it was taken");

  a_resp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_o && !resp_ready_i |=> $stable(
      payload
  ))
  else $error("response changed before it was taken");

  a_resp_no_trap_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_valid_o && !resp_trap_o |-> resp_cause_o == '0 && resp_vstart_o == '0)
  else $error("cause or vstart set on a response without a trap");

  a_resp_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !resp_valid_o && !busy_o)
  else $error("response or busy high in reset");

  // RESPONSE ORDER
  // One response for every allocated instruction, in allocation order. The
  // flush after a trap decision keeps only the trapping instruction, which
  // is then the oldest.
  logic [2:0] order_tag[16];
  logic [3:0] order_head;
  logic [3:0] order_tail;
  logic [3:0] order_count;
  logic       answered;
  assign answered    = resp_valid_o && resp_ready_i;
  assign order_count = order_tail - order_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head <= '0;
      order_tail <= '0;
    end else begin
      if (alloc_valid_i) begin
        order_tag[order_tail] <= alloc_tag_i;
      end
      if (flush_o) order_tail <= order_head + 1'b1;
      else if (alloc_valid_i) order_tail <= order_tail + 1'b1;
      if (answered) order_head <= order_head + 1'b1;
    end
  end

  a_resp_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_valid_o |-> order_count != '0 && resp_tag_o == order_tag[order_head])
  else $error("response without an instruction waiting for it, or out of allocation order");

  a_resp_none_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flush_o |-> rob_empty_o == (order_count == '0))
  else $error("allocated instructions and unanswered entries disagree");

  // OCCUPANCY
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !rob_full_o)
  else $error("allocation into a full reorder buffer");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmt_valid_o |-> !rob_empty_o)
  else $error("commit from an empty reorder buffer");

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= PTR_W'(DEPTH))
  else $error("reorder buffer holds more than its depth");

  a_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rob_empty_o == (count == '0) && rob_full_o == (count == PTR_W'(DEPTH)) && busy_o == !rob_empty_o)
  else $error("full, empty or busy disagrees with the occupancy");

  // COMMIT
  a_commit_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmt_valid_o == (resp_valid_o && resp_ready_i))
  else $error("commit without the response handshake");

  a_commit_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmt_valid_o |-> done_q[head])
  else $error("commit of an entry that is not done");

  // TRAPS
  a_trap_with_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmt_trap_o == flush_o)
  else $error("CSR restore without the flush");

  a_flush_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_o |=> !flush_o)
  else $error("flush longer than one cycle");

  a_flush_keeps_trap_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_o |-> count == PTR_W'(1) && done_q[head] && trap_q[head])
  else $error("the ROB holds more than the trapping entry in the flush cycle");

  a_trap_resp_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_valid_o && resp_trap_o |-> cmt_restore_o)
  else $error("trap response offered while the issue port can accept");

  a_no_alloc_in_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i |-> !cmt_restore_o && !(cmt_err_o && !rob_empty_o))
  else $error("allocation while a trap is pending");

  a_held_error_traps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i && cmt_err_o |=> count == PTR_W'(1) && done_q[head] && trap_q[head])
  else $error("an instruction allocated behind a held error does not trap");

  a_hold_with_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_i || sb_fault_i || cmt_err_o |-> trap_hold_o)
  else $error("grants allowed while an internal error is pending");

  // An error whose head is settled and whose register file is idle traps in
  // the next cycle, well inside the 8 cycles from detection.
  a_trap_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmt_err_o && !cmt_restore_o && head_open && vrf_idle_i && head_settled |=>
      resp_valid_o && resp_trap_o)
  else $error("settled head behind a pending error did not trap in the next cycle");

  a_detect_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (err_valid_i || sb_fault_i) && !cmt_err_o && !cmt_restore_o ##1
      head_open && vrf_idle_i && head_settled |=> resp_valid_o && resp_trap_o)
  else $error("no trap response two cycles after detection with the head settled");

  // UNDO LOG WRITE-BACK
  a_restore_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ul_restore_o != '0 |-> trap_hold_o && cmt_restore_o && wr_valid_i == '0)
  else $error("undo log written back outside a held trap");

  a_restore_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ul_restore_o == '1 |-> ul_restore_addr_o[0+:7] != ul_restore_addr_o[7+:7])
  else $error("both ports write back one element group");

endmodule

// Undo log occupancy. It shares this file with the commit checker because
// the undo log is built only inside the commit unit, whose checker file the
// unit test and the checker list name.
/* verilator lint_off DECLFILENAME */
module rgv_undo_chk #(
    parameter int DEPTH = 32,
    parameter int PTR_W = 6
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [      1:0] ul_push,
    input logic [      4:0] ul_slot0,
    input logic [      4:0] ul_slot1,
    input logic [DEPTH-1:0] ul_valid_q,
    input logic [PTR_W-1:0] ul_push_q,
    input logic [PTR_W-1:0] ul_oldest_q,
    input logic             ul_busy_q,
    input logic [PTR_W-1:0] used_o
);

  logic [PTR_W-1:0] used;
  logic [  PTR_W:0] after;
  assign used  = ul_push_q - ul_oldest_q;
  assign after = {1'b0, used} + (PTR_W + 1)'(ul_push[0]) + (PTR_W + 1)'(ul_push[1]);

  a_used_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= PTR_W'(DEPTH))
  else $error("undo log holds more than its depth");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) after <= (PTR_W + 1)'(DEPTH))
  else $error("undo log overflow");

  a_push_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!ul_push[0] || !ul_valid_q[ul_slot0]) && (!ul_push[1] || !ul_valid_q[ul_slot1]))
  else $error("undo log push over a live entry");

  a_no_push_in_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ul_busy_q |-> ul_push == '0)
  else $error("undo log push during its write-back");

  // the register file's credits start from this count, freed holes included
  a_used_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_o == used)
  else $error("undo log reports %0d entries in use, its pointers span %0d", used_o, used);

  a_clear_after_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ul_busy_q |=> ul_busy_q || (ul_valid_q == '0 && used == '0))
  else $error("undo log not empty after its write-back");

endmodule
/* verilator lint_on DECLFILENAME */

bind rgv_cmt rgv_cmt_chk #(
    .DEPTH(RGV_ROB_DEPTH),
    .PTR_W(RGV_ROB_W + 1),
    .NU   (RGV_NUNIT),
    .NWR  (RGV_NWR)
) u_cmt_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alloc_valid_i    (alloc_valid_i),
    .alloc_tag_i      (alloc_tag_i),
    .rob_full_o       (rob_full_o),
    .rob_empty_o      (rob_empty_o),
    .resp_valid_o     (resp_valid_o),
    .resp_ready_i     (resp_ready_i),
    .resp_tag_o       (resp_tag_o),
    .resp_trap_o      (resp_trap_o),
    .resp_data_o      (resp_data_o),
    .resp_cause_o     (resp_cause_o),
    .resp_vstart_o    (resp_vstart_o),
    .cmt_valid_o      (cmt_valid_o),
    .cmt_trap_o       (cmt_trap_o),
    .cmt_restore_o    (cmt_restore_o),
    .cmt_err_o        (cmt_err_o),
    .flush_o          (flush_o),
    .trap_hold_o      (trap_hold_o),
    .err_valid_i      (err_valid_i),
    .sb_fault_i       (sb_fault_i),
    .vrf_idle_i       (vrf_idle_i),
    .stop_valid_i     (stop_valid_i),
    .stop_rob_i       (stop_rob_i),
    .cpl_valid_i      (cpl_valid_i),
    .cpl_rob_i        (cpl_rob_i),
    .wr_valid_i       (wr_valid_i),
    .ul_restore_o     (ul_restore_o),
    .ul_restore_addr_o(ul_restore_addr_o),
    .busy_o           (busy_o),
    .head_q           (cmt_head_q),
    .tail_q           (cmt_tail_q),
    .done_q           (cmt_done_q),
    .trap_q           (cmt_trap_q),
    .unit_q           (cmt_unit_q)
);

bind rgv_undo rgv_undo_chk #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_undo_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ul_push    (ul_push),
    .ul_slot0   (ul_slot0),
    .ul_slot1   (ul_slot1),
    .ul_valid_q (ul_valid_q),
    .ul_push_q  (ul_push_q),
    .ul_oldest_q(ul_oldest_q),
    .ul_busy_q  (ul_busy_q),
    .used_o     (used_o)
);
