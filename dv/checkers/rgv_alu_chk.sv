// Handshake and completion checks for one ALU instance.

// The properties sample rst_ni through disable iff while the design resets
// asynchronously, which Verilator reports as a mixed use of one net.
/* verilator lint_off SYNCASYNCNET */
module rgv_alu_chk (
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
    input logic [  2:0] sat_rob_o,
    input logic         cpl_valid_o,
    input logic [  2:0] cpl_rob_o,
    input logic         rp_kill_i,
    input logic         rp_squash_i,
    input logic         rp_wbkill_i,
    input logic         flush_i,
    input logic         stop_valid_o,
    input logic [  2:0] stop_rob_o
);

  localparam int RobDepth = 8;

  // Failed properties so far, read by the testbench at the end of each test.
  int   failures = 0;

  logic write_grant;
  assign write_grant = gr_req_o && gr_gnt_i && gr_wr_en_o;

  logic ds_work;
  assign ds_work = (ds_vl_i != '0) && ({1'b0, ds_vstart_i} < ds_vl_i);

  // DISPATCHED AND NOT YET COMPLETED
  logic [RobDepth-1:0] open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_q <= '0;
    else if (flush_i) open_q <= '0;
    else begin
      if (cpl_valid_o) open_q[cpl_rob_o] <= 1'b0;
      if (ds_valid_i) open_q[ds_rob_i] <= 1'b1;
    end
  end

  // a rewind replaces the request without a grant
  logic rewinding;
  assign rewinding = rp_kill_i || rp_squash_i || flush_i;

  // REQUESTS
  property p_req_held;
    @(posedge clk_i) disable iff (!rst_ni) gr_req_o && !gr_gnt_i && !rewinding |=> gr_req_o && $stable(
        gr_rd_en_o
    ) && $stable(
        gr_rd_addr_o
    ) && $stable(
        gr_rd_chk_o
    ) && $stable(
        gr_wr_en_o
    ) && $stable(
        gr_wr_addr_o
    ) && $stable(
        gr_rob_o
    ) && $stable(
        gr_prod_o
    );
  endproperty
  a_req_held :
  assert property (p_req_held)
  else begin
    $error("request changed or dropped before its grant");
    failures++;
  end

  a_gnt_needs_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_gnt_i |-> gr_req_o)
  else begin
    $error("grant without a request");
    failures++;
  end

  a_idle_no_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ex_busy_o && !ds_valid_i |-> !gr_req_o)
  else begin
    $error("request from an idle unit without a dispatch");
    failures++;
  end

  a_dispatch_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_i |-> !ex_busy_o)
  else begin
    $error("dispatch while busy");
    failures++;
  end

  a_write_enabled_only_on_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_wr_en_o |-> gr_req_o)
  else begin
    $error("write enable without a request");
    failures++;
  end

  // FIRST REQUEST IN THE DISPATCH CYCLE
  a_dispatch_requests :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ds_valid_i && ds_work |-> gr_req_o && gr_rob_o == ds_rob_i && gr_prod_o == ds_prod_i)
  else begin
    $error("no request for the first micro-op in the dispatch cycle");
    failures++;
  end

  a_empty_no_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_i && !ds_work |-> !gr_req_o)
  else begin
    $error("request for an instruction with nothing to write");
    failures++;
  end

  // An instruction with nothing to write holds the unit until it completes, and may
  // wait only behind write-back completions.
  a_empty_holds_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ds_valid_i && !ds_work && !flush_i |=> ex_busy_o && !gr_req_o)
  else begin
    $error("empty instruction left the unit idle or requested");
    failures++;
  end

  // Busy without a request means a completion or a micro-op still in RD or EX.
  a_busy_without_req_completes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_busy_o && !gr_req_o |-> cpl_valid_o || rp_wbkill_i || $past(
      gr_gnt_i
  ) || $past(
      gr_gnt_i, 2
  ))
  else begin
    $error("busy without a request, a micro-op in flight or a completion");
    failures++;
  end

  // The unit holds its instruction until the last micro-op has left EX.
  a_busy_while_in_rd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_gnt_i && !flush_i |=> ex_busy_o)
  else begin
    $error("idle with a micro-op in RD");
    failures++;
  end

  a_busy_while_in_ex :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_gnt_i && !flush_i ##1 !flush_i |=> ex_busy_o)
  else begin
    $error("idle with a micro-op in EX");
    failures++;
  end

  // REPLAY AND FLUSH
  a_no_grant_in_squash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rp_squash_i |-> !gr_gnt_i)
  else begin
    $error("grant in a squash cycle");
    failures++;
  end

  a_killed_no_write_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rp_kill_i |=> wb_bmask_o == '0 && !sat_valid_o)
  else begin
    $error("write-back of a killed micro-op");
    failures++;
  end

  a_flush_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i |=> !ex_busy_o && !cpl_valid_o && wb_bmask_o == '0 && !stop_valid_o &&
      (ds_valid_i || !gr_req_o))
  else begin
    $error("flush left the unit busy, requesting, writing or completing");
    failures++;
  end

  a_stop_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_valid_o |-> open_q[stop_rob_o])
  else begin
    $error("stop point of an instruction not in flight");
    failures++;
  end

  // WRITE-BACK TIMING
  // A write grant reaches write-back unless RD is squashed or EX killed on the way.
  logic lost_in_rd;
  logic lost_in_ex;
  assign lost_in_rd = rp_squash_i || rp_kill_i || flush_i;
  assign lost_in_ex = rp_kill_i || flush_i;

  a_bmask_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |wb_bmask_o |-> $past(
      write_grant, 3
  ) && !$past(
      lost_in_rd, 2
  ) && !$past(
      lost_in_ex, 1
  ))
  else begin
    $error("bit mask without a write grant three cycles earlier");
    failures++;
  end

  a_sat_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sat_valid_o |-> $past(
      write_grant, 3
  ) && !$past(
      lost_in_rd, 2
  ) && !$past(
      lost_in_ex, 1
  ))
  else begin
    $error("saturation report without a write grant three cycles earlier");
    failures++;
  end

  a_sat_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sat_valid_o |-> open_q[sat_rob_o])
  else begin
    $error("saturation report for an instruction not in flight");
    failures++;
  end

  // COMPLETION
  a_cpl_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> open_q[cpl_rob_o])
  else begin
    $error("completion of an instruction not in flight");
    failures++;
  end

endmodule

bind rgv_alu rgv_alu_chk u_alu_chk (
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
    .sat_rob_o   (sat_rob_o),
    .cpl_valid_o (cpl_valid_o),
    .cpl_rob_o   (cpl_rob_o),
    .rp_kill_i   (rp_kill_i),
    .rp_squash_i (rp_squash_i),
    .rp_wbkill_i (rp_wbkill_i),
    .flush_i     (flush_i),
    .stop_valid_o(stop_valid_o),
    .stop_rob_o  (stop_rob_o)
);
