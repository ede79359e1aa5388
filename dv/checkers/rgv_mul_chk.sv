// Checks specific to the multiply unit, next to the shared unit protocol.

// The properties sample rst_ni through disable iff while the design resets
// asynchronously, which Verilator reports as a mixed use of one net.
/* verilator lint_off SYNCASYNCNET */
module rgv_mul_chk (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         ds_valid_i,
    input logic         ex_busy_o,
    input logic [  9:0] ds_vl_i,
    input logic [  8:0] ds_vstart_i,
    input logic [  2:0] ds_rob_i,
    input logic [  4:0] ds_prod_i,
    input logic [  4:0] ds_vd_i,
    input logic [  2:0] ds_war_valid_i,
    input logic [  8:0] ds_war_rob_i,
    input logic         ds_first_hold_i,
    input logic         ex_idle_o,
    input logic         gr_req_o,
    input logic         gr_first_o,
    input logic [  2:0] gr_rd_en_o,
    input logic [ 20:0] gr_rd_addr_o,
    input logic [  2:0] gr_rd_chk_o,
    input logic         gr_wr_en_o,
    input logic [  6:0] gr_wr_addr_o,
    input logic [  2:0] gr_rob_o,
    input logic [  4:0] gr_prod_o,
    input logic         gr_wr_ok_o,
    input logic         gr_gnt_i,
    input logic [127:0] wb_bmask_o,
    input logic         sat_valid_o,
    input logic [  2:0] sat_rob_o,
    input logic         cpl_valid_o,
    input logic [  2:0] cpl_rob_o,
    input logic [  4:0] cpl_valid_i,
    input logic [ 14:0] cpl_rob_i,
    input logic         ex_pub_valid_o,
    input logic [  2:0] ex_pub_rob_o,
    input logic [  5:0] ex_pub_pos_o,
    input logic         ex_pub_done_valid_o,
    input logic [  2:0] ex_pub_done_rob_o,
    input logic [  2:0] ex_pub_valid_i,
    input logic [  8:0] ex_pub_rob_i,
    input logic [ 17:0] ex_pub_pos_i,
    input logic [  2:0] ex_pub_done_valid_i,
    input logic [  8:0] ex_pub_done_rob_i,
    input logic         wb_wr_q,
    input logic         rp_kill_i,
    input logic         rp_squash_i,
    input logic         rp_wbkill_i,
    input logic         flush_i,
    input logic         stop_valid_o,
    input logic [  2:0] stop_rob_o
);

  `include "rgv_defines.vh"

  // Failed properties so far, read by the testbench at the end of each test.
  /* verilator lint_off UNUSEDSIGNAL */
  int failures;
  /* verilator lint_on UNUSEDSIGNAL */
  int protocol_failures;
  int context_failures;
  int unit_failures = 0;
  assign failures = protocol_failures + context_failures + unit_failures;

  logic [RGV_ROB_DEPTH-1:0] open;

  logic req_live;  // from the unit protocol checker

  // The in-order list below replaces the set of outstanding ROB indices.
  /* verilator lint_off PINCONNECTEMPTY */
  rgv_unit_chk #(
      .LATENCY        (RGV_LAT_MUL),
      .REQ_AT_DISPATCH(1'b1),
      .WB_VALID_EXACT (1'b1),
      .BUSY_TO_WB     (1'b0)
  ) u_unit_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ds_valid_i  (ds_valid_i),
      .ex_busy_o   (ex_busy_o),
      .ds_vl_i     (ds_vl_i),
      .ds_vstart_i (ds_vstart_i),
      .ds_rob_i    (ds_rob_i),
      .ds_prod_i   (ds_prod_i),
      .gr_req_o    (gr_req_o),
      .gr_first_o  (gr_first_o),
      .gr_rd_en_o  (gr_rd_en_o),
      .gr_rd_addr_o(gr_rd_addr_o),
      .gr_rd_chk_o (gr_rd_chk_o),
      .gr_wr_en_o  (gr_wr_en_o),
      .gr_wr_addr_o(gr_wr_addr_o),
      .gr_rob_o    (gr_rob_o),
      .gr_prod_o   (gr_prod_o),
      .gr_gnt_i    (gr_gnt_i),
      .wb_valid_i  (wb_wr_q),
      .wb_bmask_o  (wb_bmask_o),
      .sat_valid_o (sat_valid_o),
      .cpl_valid_o (cpl_valid_o),
      .cpl_rob_o   (cpl_rob_o),
      .rp_kill_i   (rp_kill_i),
      .rp_squash_i (rp_squash_i),
      .flush_i     (flush_i),
      .stop_valid_o(stop_valid_o),
      .stop_rob_o  (stop_rob_o),
      .req_live_o  (req_live),
      .open_o      (open),
      .failures_o  (protocol_failures)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  rgv_ctx_chk #(
      .UNIT   (RGV_UNIT_MUL),
      .LATENCY(RGV_LAT_MUL)
  ) u_ctx_chk (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ds_valid_i         (ds_valid_i),
      .ds_rob_i           (ds_rob_i),
      .ds_vd_i            (ds_vd_i),
      .ds_war_valid_i     (ds_war_valid_i),
      .ds_war_rob_i       (ds_war_rob_i),
      .ds_first_hold_i    (ds_first_hold_i),
      .ex_busy_o          (ex_busy_o),
      .ex_idle_o          (ex_idle_o),
      .gr_req_o           (gr_req_o),
      .gr_first_o         (gr_first_o),
      .gr_wr_en_o         (gr_wr_en_o),
      .gr_wr_addr_o       (gr_wr_addr_o),
      .gr_rob_o           (gr_rob_o),
      .gr_wr_ok_o         (gr_wr_ok_o),
      .gr_gnt_i           (gr_gnt_i),
      .cpl_valid_o        (cpl_valid_o),
      .cpl_valid_i        (cpl_valid_i),
      .cpl_rob_i          (cpl_rob_i),
      .ex_pub_valid_o     (ex_pub_valid_o),
      .ex_pub_rob_o       (ex_pub_rob_o),
      .ex_pub_pos_o       (ex_pub_pos_o),
      .ex_pub_done_valid_o(ex_pub_done_valid_o),
      .ex_pub_done_rob_o  (ex_pub_done_rob_o),
      .ex_pub_valid_i     (ex_pub_valid_i),
      .ex_pub_rob_i       (ex_pub_rob_i),
      .ex_pub_pos_i       (ex_pub_pos_i),
      .ex_pub_done_valid_i(ex_pub_done_valid_i),
      .ex_pub_done_rob_i  (ex_pub_done_rob_i),
      .rp_wbkill_i        (rp_wbkill_i),
      .flush_i            (flush_i),
      .open_i             (open),
      .req_live_i         (req_live),
      .failures_o         (context_failures)
  );

  // OUTSTANDING INSTRUCTIONS
  // Dispatched and not yet completed, oldest first.
  logic [RGV_ROB_W-1:0] rob_fifo[RGV_ROB_DEPTH];
  logic [RGV_ROB_W:0] count_q;
  logic [RGV_ROB_W-1:0] head_q;
  logic [RGV_ROB_W-1:0] tail_q;

  // After a suppressed write-back the instruction never completes, so completions
  // are no longer in order until the flush that follows.
  logic poisoned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      poisoned_q <= 1'b0;
    end else if (flush_i) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      poisoned_q <= 1'b0;
    end else begin
      if (ds_valid_i) begin
        rob_fifo[tail_q] <= ds_rob_i;
        tail_q <= tail_q + 1'b1;
      end
      if (cpl_valid_o) head_q <= head_q + 1'b1;
      count_q <= count_q + (RGV_ROB_W + 1)'(ds_valid_i) - (RGV_ROB_W + 1)'(cpl_valid_o);
      if (rp_wbkill_i) poisoned_q <= 1'b1;
    end
  end

  // REQUESTS
  a_mask_load_reads_v0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_live && !gr_wr_en_o |-> gr_rd_en_o == 3'b001 && gr_rd_addr_o[6:2] == 5'd0)
  else begin
    $error("a micro-op without a write is not a read of v0");
    unit_failures++;
  end

  // IN-ORDER COMPLETION
  a_cpl_dispatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && !poisoned_q |-> count_q != 0 && cpl_rob_o == rob_fifo[head_q])
  else begin
    $error("completion of no outstanding instruction, or out of order");
    unit_failures++;
  end

  a_sat_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sat_valid_o && !poisoned_q |-> count_q != 0 && sat_rob_o == rob_fifo[head_q])
  else begin
    $error("saturation report for an instruction that is not the oldest outstanding");
    unit_failures++;
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q < (RGV_ROB_W + 1)'(RGV_ROB_DEPTH))
  else begin
    $error("more outstanding instructions than the checker tracks");
    unit_failures++;
  end

  a_idle_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q == 0 && !ds_valid_i && !poisoned_q |-> !req_live && !ex_busy_o)
  else begin
    $error("request or busy with nothing outstanding");
    unit_failures++;
  end

endmodule

bind rgv_mul rgv_mul_chk u_mul_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ds_valid_i  (ds_valid_i),
    .ex_busy_o   (ex_busy_o),
    .ds_vl_i     (ds_vl_i),
    .ds_vstart_i (ds_vstart_i),
    .ds_rob_i    (ds_rob_i),
    .ds_prod_i   (ds_prod_i),
    .ds_vd_i     (ds_vd_i),
    .ds_war_valid_i(ds_war_valid_i),
    .ds_war_rob_i(ds_war_rob_i),
    .ds_first_hold_i(ds_first_hold_i),
    .ex_idle_o   (ex_idle_o),
    .gr_req_o    (gr_req_o),
    .gr_first_o  (gr_first_o),
    .gr_rd_en_o  (gr_rd_en_o),
    .gr_rd_addr_o(gr_rd_addr_o),
    .gr_rd_chk_o (gr_rd_chk_o),
    .gr_wr_en_o  (gr_wr_en_o),
    .gr_wr_addr_o(gr_wr_addr_o),
    .gr_rob_o    (gr_rob_o),
    .gr_prod_o   (gr_prod_o),
    .gr_wr_ok_o  (gr_wr_ok_o),
    .gr_gnt_i    (gr_gnt_i),
    .wb_bmask_o  (wb_bmask_o),
    .sat_valid_o (sat_valid_o),
    .sat_rob_o   (sat_rob_o),
    .cpl_valid_o (cpl_valid_o),
    .cpl_rob_o   (cpl_rob_o),
    .cpl_valid_i (cpl_valid_i),
    .cpl_rob_i   (cpl_rob_i),
    .ex_pub_valid_o(ex_pub_valid_o),
    .ex_pub_rob_o(ex_pub_rob_o),
    .ex_pub_pos_o(ex_pub_pos_o),
    .ex_pub_done_valid_o(ex_pub_done_valid_o),
    .ex_pub_done_rob_o(ex_pub_done_rob_o),
    .ex_pub_valid_i(ex_pub_valid_i),
    .ex_pub_rob_i(ex_pub_rob_i),
    .ex_pub_pos_i(ex_pub_pos_i),
    .ex_pub_done_valid_i(ex_pub_done_valid_i),
    .ex_pub_done_rob_i(ex_pub_done_rob_i),
    .wb_wr_q     (wb_wr_q),
    .rp_kill_i   (rp_kill_i),
    .rp_squash_i (rp_squash_i),
    .rp_wbkill_i (rp_wbkill_i),
    .flush_i     (flush_i),
    .stop_valid_o(stop_valid_o),
    .stop_rob_o  (stop_rob_o)
);
