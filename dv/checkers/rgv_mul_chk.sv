// Bound checker of the multiply unit: request handshake, write-back timing and completions.
module rgv_mul_chk (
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
    input logic         wb_wr_q,
    input logic         rp_kill_i,
    input logic         rp_squash_i,
    input logic         rp_wbkill_i,
    input logic         flush_i,
    input logic         stop_valid_o,
    input logic [  2:0] stop_rob_o
);

  localparam int LAT = 5;
  localparam int DEPTH = 8;

  // Failed properties so far, read by the testbench at the end of each test.
  int failures = 0;

  // OUTSTANDING INSTRUCTIONS
  // Dispatched and not yet completed, oldest first.
  logic [2:0] rob_fifo[DEPTH];
  logic [3:0] count_q;
  logic [2:0] head_q;
  logic [2:0] tail_q;

  // After a suppressed write-back the instruction never completes, so completions
  // are no longer in order until the flush that follows.
  logic poisoned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else if (flush_i) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      if (ds_valid_i) begin
        rob_fifo[tail_q] <= ds_rob_i;
        tail_q <= tail_q + 3'd1;
      end
      if (cpl_valid_o) head_q <= head_q + 3'd1;
      count_q <= count_q + 4'(ds_valid_i) - 4'(cpl_valid_o);
    end
  end

  wire ds_work = (ds_vl_i != '0) && ({1'b0, ds_vstart_i} < ds_vl_i);

  logic [DEPTH-1:0] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      poisoned_q <= 1'b0;
    end else if (flush_i) begin
      open_q <= '0;
      poisoned_q <= 1'b0;
    end else begin
      if (cpl_valid_o) open_q[cpl_rob_o] <= 1'b0;
      if (ds_valid_i) open_q[ds_rob_i] <= 1'b1;
      if (rp_wbkill_i) poisoned_q <= 1'b1;
    end
  end

  // a rewind replaces the request without a grant
  wire rewinding = rp_kill_i || rp_squash_i || flush_i;
  wire write_grant = gr_req_o && gr_gnt_i && gr_wr_en_o;

  wire [42:0] req_fields = {
    gr_rd_en_o, gr_rd_addr_o, gr_rd_chk_o, gr_wr_en_o, gr_wr_addr_o, gr_rob_o, gr_prod_o
  };

  // The asynchronous reset also disables the properties, which Verilator reports as a
  // reset used both ways.
  /* verilator lint_off SYNCASYNCNET */

  // HANDSHAKE
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_req_o && !gr_gnt_i && !rewinding |=> gr_req_o && $stable(
      req_fields
  ))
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

  a_dispatch_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_i |-> !ex_busy_o)
  else begin
    $error("dispatch while busy");
    failures++;
  end

  a_idle_no_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ex_busy_o && !ds_valid_i |-> !gr_req_o)
  else begin
    $error("request from an idle unit without a dispatch");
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

  a_mask_load_reads_v0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_req_o && !gr_wr_en_o |-> gr_rd_en_o == 3'b001 && gr_rd_addr_o[6:2] == 5'd0)
  else begin
    $error("a micro-op without a write is not a read of v0");
    failures++;
  end

  // WRITE-BACK TIMING
  // A write grant reaches write-back unless RD is squashed or EX1 killed on the way.
  a_wb_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_grant ##1 !rewinding ##1 !rp_kill_i && !flush_i ##1 !flush_i ##1 !flush_i |=> wb_wr_q)
  else begin
    $error("no write-back five cycles after a write grant");
    failures++;
  end

  a_wb_only_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_wr_q |-> $past(
      write_grant, LAT
  ) && !$past(
      rewinding, LAT - 1
  ) && !$past(
      rp_kill_i || flush_i, LAT - 2
  ) && !$past(
      flush_i, 2
  ) && !$past(
      flush_i, 1
  ))
  else begin
    $error("write-back without a write grant five cycles earlier");
    failures++;
  end

  a_bmask_in_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_bmask_o != '0 |-> wb_wr_q)
  else begin
    $error("bit mask outside a write-back cycle");
    failures++;
  end

  a_sat_in_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sat_valid_o |-> wb_wr_q)
  else begin
    $error("saturation report outside a write-back cycle");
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
      rp_kill_i |-> ##3 wb_bmask_o == '0 && !sat_valid_o && !wb_wr_q)
  else begin
    $error("write-back of a micro-op killed in EX1");
    failures++;
  end

  // The unit holds its instruction until the last micro-op has left EX1.
  a_busy_while_in_rd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_gnt_i && !flush_i |=> ex_busy_o)
  else begin
    $error("idle with a micro-op in RD");
    failures++;
  end

  a_busy_while_in_ex1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_gnt_i && !flush_i ##1 !flush_i |=> ex_busy_o)
  else begin
    $error("idle with a micro-op in EX1");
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

  // COMPLETION
  a_cpl_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> open_q[cpl_rob_o])
  else begin
    $error("completion of an instruction not in flight");
    failures++;
  end

  a_cpl_dispatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && !poisoned_q |-> count_q != 0 && cpl_rob_o == rob_fifo[head_q])
  else begin
    $error("completion of no outstanding instruction, or out of order");
    failures++;
  end

  a_sat_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sat_valid_o && !poisoned_q |-> count_q != 0 && sat_rob_o == rob_fifo[head_q])
  else begin
    $error("saturation report for an instruction that is not the oldest outstanding");
    failures++;
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q < 4'(DEPTH))
  else begin
    $error("more outstanding instructions than the checker tracks");
    failures++;
  end

  a_idle_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q == 0 && !ds_valid_i && !poisoned_q |-> !gr_req_o && !ex_busy_o)
  else begin
    $error("request or busy with nothing outstanding");
    failures++;
  end

  /* verilator lint_on SYNCASYNCNET */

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
    .wb_wr_q     (wb_wr_q),
    .rp_kill_i   (rp_kill_i),
    .rp_squash_i (rp_squash_i),
    .rp_wbkill_i (rp_wbkill_i),
    .flush_i     (flush_i),
    .stop_valid_o(stop_valid_o),
    .stop_rob_o  (stop_rob_o)
);
