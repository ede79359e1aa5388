// Checks specific to the reduction and permute unit, next to the shared unit protocol.

// The properties sample rst_ni through disable iff while the design resets
// asynchronously, which Verilator reports as a mixed use of one net.
/* verilator lint_off SYNCASYNCNET */
module rgv_rdp_chk (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         ds_valid_i,
    input logic         ex_busy_o,
    input logic [  9:0] ds_vl_i,
    input logic [  8:0] ds_vstart_i,
    input logic [  2:0] ds_rob_i,
    input logic [  4:0] ds_prod_i,
    input logic         gr_req_o,
    input logic [  2:0] gr_rd_en_o,
    input logic [ 20:0] gr_rd_addr_o,
    input logic [  2:0] gr_rd_chk_o,
    input logic         gr_wr_en_o,
    input logic [  6:0] gr_wr_addr_o,
    input logic [  2:0] gr_rob_o,
    input logic [  4:0] gr_prod_o,
    input logic         gr_gnt_i,
    input logic [127:0] wb_bmask_o,
    input logic         sat_valid_o,
    input logic         cpl_valid_o,
    input logic [  2:0] cpl_rob_o,
    input logic         wb_valid_q,
    input logic         rp_kill_i,
    input logic         rp_squash_i,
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
  int unit_failures = 0;
  assign failures = protocol_failures + unit_failures;

  // Completions may come out of dispatch order (an instruction with nothing to
  // do completes at once), so the shared checker keeps one bit per ROB index.
  logic [RGV_ROB_DEPTH-1:0] open;

  // The unit stages no first micro-op, so every request is live.
  /* verilator lint_off PINCONNECTEMPTY */
  rgv_unit_chk #(
      .LATENCY        (RGV_LAT_RDP),
      .REQ_AT_DISPATCH(1'b0),
      .WB_VALID_EXACT (1'b1)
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
      .gr_first_o  (1'b0),
      .gr_rd_en_o  (gr_rd_en_o),
      .gr_rd_addr_o(gr_rd_addr_o),
      .gr_rd_chk_o (gr_rd_chk_o),
      .gr_wr_en_o  (gr_wr_en_o),
      .gr_wr_addr_o(gr_wr_addr_o),
      .gr_rob_o    (gr_rob_o),
      .gr_prod_o   (gr_prod_o),
      .gr_gnt_i    (gr_gnt_i),
      .wb_valid_i  (wb_valid_q),
      .wb_bmask_o  (wb_bmask_o),
      .sat_valid_o (sat_valid_o),
      .cpl_valid_o (cpl_valid_o),
      .cpl_rob_o   (cpl_rob_o),
      .rp_kill_i   (rp_kill_i),
      .rp_squash_i (rp_squash_i),
      .flush_i     (flush_i),
      .stop_valid_o(stop_valid_o),
      .stop_rob_o  (stop_rob_o),
      .req_live_o  (),
      .open_o      (open),
      .failures_o  (protocol_failures)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // LAST WRITE GRANT
  logic                 wr_gnt_q;
  logic [RGV_EGA_W-1:0] wr_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_gnt_q  <= 1'b0;
      wr_addr_q <= '0;
    end else begin
      wr_gnt_q  <= gr_req_o && gr_gnt_i && gr_wr_en_o;
      wr_addr_q <= gr_wr_addr_o;
    end
  end

  // DISPATCH AND REQUESTS
  a_busy_after_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_i && !flush_i |=> ex_busy_o)
  else begin
    $error("not busy in the cycle after dispatch");
    unit_failures++;
  end

  a_req_something :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_req_o |-> gr_rd_en_o != 3'b000 || gr_wr_en_o)
  else begin
    $error("micro-op that neither reads nor writes");
    unit_failures++;
  end

  a_no_slot2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_req_o |-> !gr_rd_en_o[RGV_SLOT_VD])
  else begin
    $error("read of operand slot 2");
    unit_failures++;
  end

  // A slide-down may overlap vd and vs2. Reading an element group whose write
  // was granted one cycle earlier would read it before that write lands.
  a_no_read_after_own_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_req_o && wr_gnt_q |->
      !(gr_rd_en_o[0] && gr_rd_addr_o[6:0] == wr_addr_q) &&
      !(gr_rd_en_o[1] && gr_rd_addr_o[13:7] == wr_addr_q))
  else begin
    $error("read of an element group whose own write is still ahead");
    unit_failures++;
  end

  a_req_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_req_o |-> open[gr_rob_o])
  else begin
    $error("request for an instruction that is not outstanding");
    unit_failures++;
  end

  a_dispatch_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_i |-> !open[ds_rob_i])
  else begin
    $error("dispatch of a ROB index that is still outstanding");
    unit_failures++;
  end

  // WRITE-BACK
  a_no_sat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sat_valid_o)
  else begin
    $error("saturation report from a unit without saturating operations");
    unit_failures++;
  end

endmodule

bind rgv_rdp rgv_rdp_chk u_rdp_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ds_valid_i  (ds_valid_i),
    .ex_busy_o   (ex_busy_o),
    .ds_vl_i     (ds_vl_i),
    .ds_vstart_i (ds_vstart_i),
    .ds_rob_i    (ds_rob_i),
    .ds_prod_i   (ds_prod_i),
    .gr_req_o    (gr_req_o),
    .gr_rd_en_o  (gr_rd_en_o),
    .gr_rd_addr_o(gr_rd_addr_o),
    .gr_rd_chk_o (gr_rd_chk_o),
    .gr_wr_en_o  (gr_wr_en_o),
    .gr_wr_addr_o(gr_wr_addr_o),
    .gr_rob_o    (gr_rob_o),
    .gr_prod_o   (gr_prod_o),
    .gr_gnt_i    (gr_gnt_i),
    .wb_bmask_o  (wb_bmask_o),
    .sat_valid_o (sat_valid_o),
    .cpl_valid_o (cpl_valid_o),
    .cpl_rob_o   (cpl_rob_o),
    .wb_valid_q  (wb_valid_q),
    .rp_kill_i   (rp_kill_i),
    .rp_squash_i (rp_squash_i),
    .flush_i     (flush_i),
    .stop_valid_o(stop_valid_o),
    .stop_rob_o  (stop_rob_o)
);
