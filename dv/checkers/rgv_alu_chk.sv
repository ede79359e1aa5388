// Checks specific to one ALU instance, next to the shared unit protocol.

// The properties sample rst_ni through disable iff while the design resets
// asynchronously, which Verilator reports as a mixed use of one net.
/* verilator lint_off SYNCASYNCNET */
module rgv_alu_chk #(
    parameter int UNIT = 0
) (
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

  logic req_live;  // from the unit protocol checker

  logic [RGV_ROB_DEPTH-1:0] open;

  logic ds_empty;
  assign ds_empty = (ds_vl_i == '0) || ({1'b0, ds_vstart_i} >= ds_vl_i);

  // The ALU has no write-back valid at its ports, so a write-back is a cycle with a
  // bit mask or a saturation report, and a fully masked write goes unseen.
  rgv_unit_chk #(
      .LATENCY        (RGV_LAT_ALU),
      .REQ_AT_DISPATCH(1'b1),
      .WB_VALID_EXACT (1'b0),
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
      .wb_valid_i  (|wb_bmask_o || sat_valid_o),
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

  rgv_ctx_chk #(
      .UNIT   (UNIT),
      .LATENCY(RGV_LAT_ALU)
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

  // REQUESTS
  a_write_enabled_only_on_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_wr_en_o |-> gr_req_o)
  else begin
    $error("write enable without a request");
    unit_failures++;
  end

  // An instruction with nothing to write is held until it completes.
  a_empty_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_i && ds_empty && !flush_i |=> !ex_idle_o)
  else begin
    $error("empty instruction not held");
    unit_failures++;
  end

  // SATURATION
  a_sat_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sat_valid_o |-> open[sat_rob_o])
  else begin
    $error("saturation report for an instruction not in flight");
    unit_failures++;
  end

endmodule

bind rgv_alu rgv_alu_chk #(
    .UNIT(UNIT)
) u_alu_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .ds_valid_i         (ds_valid_i),
    .ex_busy_o          (ex_busy_o),
    .ds_vl_i            (ds_vl_i),
    .ds_vstart_i        (ds_vstart_i),
    .ds_rob_i           (ds_rob_i),
    .ds_prod_i          (ds_prod_i),
    .ds_vd_i            (ds_vd_i),
    .ds_war_valid_i     (ds_war_valid_i),
    .ds_war_rob_i       (ds_war_rob_i),
    .ds_first_hold_i    (ds_first_hold_i),
    .ex_idle_o          (ex_idle_o),
    .gr_req_o           (gr_req_o),
    .gr_first_o         (gr_first_o),
    .gr_rd_en_o         (gr_rd_en_o),
    .gr_rd_addr_o       (gr_rd_addr_o),
    .gr_rd_chk_o        (gr_rd_chk_o),
    .gr_wr_en_o         (gr_wr_en_o),
    .gr_wr_addr_o       (gr_wr_addr_o),
    .gr_rob_o           (gr_rob_o),
    .gr_prod_o          (gr_prod_o),
    .gr_wr_ok_o         (gr_wr_ok_o),
    .gr_gnt_i           (gr_gnt_i),
    .wb_bmask_o         (wb_bmask_o),
    .sat_valid_o        (sat_valid_o),
    .sat_rob_o          (sat_rob_o),
    .cpl_valid_o        (cpl_valid_o),
    .cpl_rob_o          (cpl_rob_o),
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
    .rp_kill_i          (rp_kill_i),
    .rp_squash_i        (rp_squash_i),
    .rp_wbkill_i        (rp_wbkill_i),
    .flush_i            (flush_i),
    .stop_valid_o       (stop_valid_o),
    .stop_rob_o         (stop_rob_o)
);
