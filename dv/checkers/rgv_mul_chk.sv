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
    input logic         wb_wr_q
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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

  wire [42:0] req_fields = {
    gr_rd_en_o, gr_rd_addr_o, gr_rd_chk_o, gr_wr_en_o, gr_wr_addr_o, gr_rob_o, gr_prod_o
  };

  // The asynchronous reset also disables the properties, which Verilator reports as a
  // reset used both ways.
  /* verilator lint_off SYNCASYNCNET */

  // HANDSHAKE
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_req_o && !gr_gnt_i |=> gr_req_o && $stable(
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
  a_wb_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_req_o && gr_gnt_i && gr_wr_en_o |-> ##LAT wb_wr_q)
  else begin
    $error("no write-back five cycles after a write grant");
    failures++;
  end

  a_wb_only_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_wr_q |-> $past(
      gr_req_o && gr_gnt_i && gr_wr_en_o, LAT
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

  // COMPLETION
  a_cpl_dispatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o |-> count_q != 0 && cpl_rob_o == rob_fifo[head_q])
  else begin
    $error("completion of no outstanding instruction, or out of order");
    failures++;
  end

  a_sat_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sat_valid_o |-> count_q != 0 && sat_rob_o == rob_fifo[head_q])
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
      count_q == 0 && !ds_valid_i |-> !gr_req_o && !ex_busy_o)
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
    .wb_wr_q     (wb_wr_q)
);
